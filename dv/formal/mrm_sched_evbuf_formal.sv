// Event buffer proof harness

module mrm_sched_evbuf_formal #(
    parameter int Depth = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        issue_req,
    input logic [51:0] issue_data,
    input logic        c_ready,
    input logic        k_ready,
    input logic [ 7:0] watch_index
);

  localparam int PtrW = $clog2(Depth) + 1;
  localparam int CountW = 8;
  localparam int WaitLimit = 4;
  localparam int JobLimit = 200;

  // Issue pipeline of the scheduler: an event issues when there is room and
  // reaches the buffer two cycles later, and an end drops what is in flight
  logic            room;
  logic            issue;
  logic [PtrW-1:0] issue_ptr_q;
  logic            valid_s1;
  logic            valid_s2;
  logic [    51:0] data_s1;
  logic [    51:0] data_s2;

  assign issue = issue_req && room && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ptr_q <= '0;
      valid_s1    <= 1'b0;
      valid_s2    <= 1'b0;
    end else begin
      if (flush) issue_ptr_q <= '0;
      else if (issue) issue_ptr_q <= issue_ptr_q + 1'b1;
      valid_s1 <= issue;
      valid_s2 <= valid_s1 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    data_s1 <= issue_data;
    data_s2 <= data_s1;
  end

  logic        c_valid;
  logic [51:0] c_event;
  logic        k_valid;
  logic [51:0] k_event;

  mrm_sched_evbuf #(
      .DEPTH    (Depth),
      .FLOP_ROWS(2)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .issue_ptr(issue_ptr_q),
      .room     (room),
      .wr_en    (valid_s2),
      .wr_data  (data_s2),
      .c_valid  (c_valid),
      .c_ready  (c_ready),
      .c_event  (c_event),
      .k_valid  (k_valid),
      .k_ready  (k_ready),
      .k_event  (k_event)
  );

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_n);
    else assume (rst_n);
  end

  // Watch one event of the job, chosen by the solver and held
  logic [CountW-1:0] watch_held_q;
  always_ff @(posedge clk) watch_held_q <= watch_index;
  always_comb if (!first_q) assume (watch_index == watch_held_q);

  // Count writes and takes of each reader within the job
  logic              write;
  logic              c_take;
  logic              k_take;
  logic [CountW-1:0] written_q;
  logic [CountW-1:0] c_taken_q;
  logic [CountW-1:0] k_taken_q;
  logic              watch_seen_q;
  logic [      51:0] watch_data_q;
  logic [       3:0] c_wait_q;
  logic [       3:0] k_wait_q;

  assign write  = valid_s2 && !flush;
  assign c_take = c_valid && c_ready;
  assign k_take = k_valid && k_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q    <= '0;
      c_taken_q    <= '0;
      k_taken_q    <= '0;
      watch_seen_q <= 1'b0;
      c_wait_q     <= '0;
      k_wait_q     <= '0;
    end else if (flush) begin
      written_q    <= '0;
      c_taken_q    <= '0;
      k_taken_q    <= '0;
      watch_seen_q <= 1'b0;
      c_wait_q     <= '0;
      k_wait_q     <= '0;
    end else begin
      written_q <= written_q + CountW'(write);
      c_taken_q <= c_taken_q + CountW'(c_take);
      k_taken_q <= k_taken_q + CountW'(k_take);
      if (write && written_q == watch_index) watch_seen_q <= 1'b1;
      c_wait_q <= (written_q != c_taken_q && !c_valid) ? c_wait_q + 4'd1 : 4'd0;
      k_wait_q <= (written_q != k_taken_q && !k_valid) ? k_wait_q + 4'd1 : 4'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (write && written_q == watch_index) watch_data_q <= data_s2;
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first_q && !flush) begin
      // A write never lands on an event that a reader still needs
      a_c_no_overwrite : assert (!write || written_q - c_taken_q < CountW'(Depth));
      a_k_no_overwrite : assert (!write || written_q - k_taken_q < CountW'(Depth));

      // Each reader takes only written events
      a_c_written : assert (!c_take || c_taken_q != written_q);
      a_k_written : assert (!k_take || k_taken_q != written_q);

      // The n-th event taken is the n-th event written
      a_c_in_order : assert (!(c_take && c_taken_q == watch_index) ||
          (watch_seen_q && c_event == watch_data_q));
      a_k_in_order : assert (!(k_take && k_taken_q == watch_index) ||
          (watch_seen_q && k_event == watch_data_q));

      // A written event is offered within a few cycles
      a_c_offered : assert (c_wait_q < 4'(WaitLimit));
      a_k_offered : assert (k_wait_q < 4'(WaitLimit));
    end
  end

  // Keep jobs short of the counter range
  always_comb assume (written_q < CountW'(JobLimit));

  // Pointers, queues and the watched event for the induction
  localparam int QueueDepth = 4;

  logic [PtrW-1:0] c_fetched;
  logic [PtrW-1:0] k_fetched;
  logic [     2:0] c_queued;
  logic [     2:0] k_queued;
  logic [CountW-1:0] c_ahead;
  logic [CountW-1:0] k_ahead;
  logic [CountW-1:0] c_watch_offset;
  logic [CountW-1:0] k_watch_offset;
  logic            c_pending;
  logic            k_pending;

  assign c_queued = dut.g_reader[0].queue.count_q;
  assign k_queued = dut.g_reader[1].queue.count_q;
  assign c_fetched = dut.fetch_ptr_q[0] - dut.consume_ptr_q[0];
  assign k_fetched = dut.fetch_ptr_q[1] - dut.consume_ptr_q[1];
  assign c_ahead = written_q - c_taken_q;
  assign k_ahead = written_q - k_taken_q;
  assign c_watch_offset = watch_index - c_taken_q;
  assign k_watch_offset = watch_index - k_taken_q;
  assign c_pending = watch_index >= c_taken_q && watch_index < written_q;
  assign k_pending = watch_index >= k_taken_q && watch_index < written_q;

  logic running_q = 1'b0;
  always_ff @(posedge clk) running_q <= rst_n;

  always_ff @(posedge clk) begin
    if (rst_n && running_q) begin
      a_issue_count : assert (issue_ptr_q == PtrW'(written_q) + PtrW'(valid_s1) + PtrW'(valid_s2));
      a_write_ptr : assert (dut.wr_ptr_q == PtrW'(written_q));
      a_scrub_ahead : assert (dut.scrub_ptr_q[PtrW-1] || CountW'(dut.scrub_ptr_q) >= written_q);
      a_c_consume_ptr : assert (dut.consume_ptr_q[0] == PtrW'(c_taken_q));
      a_k_consume_ptr : assert (dut.consume_ptr_q[1] == PtrW'(k_taken_q));
      a_c_ahead : assert (c_taken_q <= written_q && c_ahead <= CountW'(Depth));
      a_k_ahead : assert (k_taken_q <= written_q && k_ahead <= CountW'(Depth));
      a_c_fetched : assert (c_fetched == PtrW'(c_queued) + PtrW'(dut.inflight_q[0]) &&
          c_fetched <= PtrW'(QueueDepth) && CountW'(c_fetched) <= c_ahead);
      a_k_fetched : assert (k_fetched == PtrW'(k_queued) + PtrW'(dut.inflight_q[1]) &&
          k_fetched <= PtrW'(QueueDepth) && CountW'(k_fetched) <= k_ahead);
      a_one_inflight : assert (!(dut.inflight_q[0] && dut.inflight_q[1]));
      a_c_queue_ptrs : assert (dut.g_reader[0].queue.wr_ptr_q ==
          dut.g_reader[0].queue.rd_ptr_q + c_queued[1:0]);
      a_k_queue_ptrs : assert (dut.g_reader[1].queue.wr_ptr_q ==
          dut.g_reader[1].queue.rd_ptr_q + k_queued[1:0]);
      a_queues_open : assert (dut.g_reader[0].queue.active_q && dut.g_reader[1].queue.active_q);
      a_watch_seen : assert (watch_seen_q == (watch_index < written_q));
      a_c_wait : assert (flush || c_wait_q <= 4'd3 && (c_valid || written_q == c_taken_q ||
          (dut.inflight_q[0] ? c_wait_q <= 4'd2 : dut.grant[0] ? c_wait_q <= 4'd1 : c_wait_q == 4'd0)));
      a_k_wait : assert (flush || k_wait_q <= 4'd3 && (k_valid || written_q == k_taken_q ||
          (dut.inflight_q[1] ? k_wait_q <= 4'd2 : dut.grant[1] ? k_wait_q <= 4'd1 : k_wait_q == 4'd0)));

      // The watched event sits in the queue, in the read stage or in the RAM
      if (watch_seen_q && c_pending) begin
        if (c_watch_offset < CountW'(c_queued)) begin
          a_c_watch_queue : assert (dut.g_reader[0].queue.g_flops.memory[
              dut.g_reader[0].queue.rd_ptr_q + c_watch_offset[1:0]] == watch_data_q);
        end else if (c_watch_offset < CountW'(c_fetched)) begin
          a_c_watch_read : assert (dut.ram.g_flops.rd_data_q == watch_data_q);
        end else begin
          a_c_watch_ram : assert (dut.ram.g_flops.memory[watch_index[PtrW-2:0]] == watch_data_q);
        end
      end
      if (watch_seen_q && k_pending) begin
        if (k_watch_offset < CountW'(k_queued)) begin
          a_k_watch_queue : assert (dut.g_reader[1].queue.g_flops.memory[
              dut.g_reader[1].queue.rd_ptr_q + k_watch_offset[1:0]] == watch_data_q);
        end else if (k_watch_offset < CountW'(k_fetched)) begin
          a_k_watch_read : assert (dut.ram.g_flops.rd_data_q == watch_data_q);
        end else begin
          a_k_watch_ram : assert (dut.ram.g_flops.memory[watch_index[PtrW-2:0]] == watch_data_q);
        end
      end
    end
  end

  // Follow the read-back of each half, the rows of the RAM. A row leaves the
  // read-back only after a read of it that reaches the read register, and
  // the read-back reads the first entry of a row only once it was written
  // after the job end. At this depth the RAM is in flops, where every read
  // loads the read register and none is forwarded.
  localparam int RowDepth = Depth / 2;

  logic [1:0] base_write;
  logic [1:0] base_written_q;
  logic [1:0] row_read_q;

  assign base_write[0] = dut.ram_wr_en && dut.ram_wr_addr == '0;
  assign base_write[1] = dut.ram_wr_en && int'(dut.ram_wr_addr) == RowDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_written_q <= '0;
      row_read_q     <= '0;
    end else begin
      base_written_q <= (flush ? 2'b00 : base_written_q) | base_write;
      if (flush) row_read_q <= '0;
      else if (dut.rd_en) row_read_q[int'(dut.rd_addr)/RowDepth] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && running_q) begin
      a_row_read_back : assert ((dut.row_due_q | row_read_q) == 2'b11);
      a_row_base : assert (!dut.scrub_read || dut.rd_addr != '0 || base_written_q[0]);
      a_row_base_last : assert (!dut.scrub_read || int'(dut.rd_addr) != RowDepth ||
          base_written_q[1]);
      a_row_written : assert (dut.row_written_q == base_written_q);
      a_row_flops : assert (dut.ROW_DEPTH == RowDepth && !dut.rd_collide);
    end
  end

  // Reach a full buffer, a stalled producer and a wrap for both readers
  always_ff @(posedge clk) begin
    if (rst_n && !first_q && !flush) begin
      c_full : cover (written_q - k_taken_q == CountW'(Depth) && !room);
      c_c_wrap : cover (c_take && c_taken_q == CountW'(Depth));
      c_k_wrap : cover (k_take && k_taken_q == CountW'(Depth));
    end
  end

endmodule
