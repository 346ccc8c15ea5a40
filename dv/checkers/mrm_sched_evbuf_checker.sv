// Pulse event buffer checker

module mrm_sched_evbuf_checker #(
    parameter int DEPTH = 256,
    parameter int ROW_DEPTH = 128,
    parameter int EV_W = 52,
    parameter int WAIT_LIMIT = 4,
    parameter int QUEUE_DEPTH = 4,
    parameter bit MACRO_FORM = 1,
    parameter int ROWS_IN_RAM = (DEPTH + ROW_DEPTH - 1) / ROW_DEPTH
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     wr_en,
    input logic [         EV_W-1:0] wr_data,
    input logic                     c_valid,
    input logic                     c_ready,
    input logic [         EV_W-1:0] c_event,
    input logic                     k_valid,
    input logic                     k_ready,
    input logic [         EV_W-1:0] k_event,
    input logic                     ram_wr_en,
    input logic [$clog2(DEPTH)-1:0] ram_wr_addr,
    input logic [         EV_W-1:0] ram_wr_data,
    input logic                     ram_rd_en,
    input logic [$clog2(DEPTH)-1:0] ram_rd_addr,
    input logic [         EV_W-1:0] ram_rd_data,
    input logic                     scrub_done,
    input logic [  ROWS_IN_RAM-1:0] row_due,
    input logic [         EV_W-1:0] c_queue_memory[QUEUE_DEPTH],
    input logic [         EV_W-1:0] k_queue_memory[QUEUE_DEPTH]
);

  // Check nothing before the first clock edge that sees reset. From random
  // initial state the synchronized reset can start high with no falling edge,
  // and the design then runs one cycle from that state before it is reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  localparam int SHADOW = 2 * DEPTH;

  logic            write;
  logic            c_take;
  logic            k_take;
  int              written_q;
  int              c_taken_q;
  int              k_taken_q;
  int              c_wait_q;
  int              k_wait_q;
  logic [EV_W-1:0] shadow_q  [SHADOW];

  assign write  = wr_en && !flush;
  assign c_take = c_valid && c_ready;
  assign k_take = k_valid && k_ready;

  // Count writes and takes within the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= 0;
      c_taken_q <= 0;
      k_taken_q <= 0;
      c_wait_q  <= 0;
      k_wait_q  <= 0;
    end else if (flush) begin
      written_q <= 0;
      c_taken_q <= 0;
      k_taken_q <= 0;
      c_wait_q  <= 0;
      k_wait_q  <= 0;
    end else begin
      written_q <= written_q + int'(write);
      c_taken_q <= c_taken_q + int'(c_take);
      k_taken_q <= k_taken_q + int'(k_take);
      c_wait_q  <= (written_q != c_taken_q && !c_valid) ? c_wait_q + 1 : 0;
      k_wait_q  <= (written_q != k_taken_q && !k_valid) ? k_wait_q + 1 : 0;
    end
  end

  // Keep every written event for the compare
  always_ff @(posedge clk) begin
    if (write) shadow_q[written_q%SHADOW] <= wr_data;
  end

  // No overwrite of a needed event
  a_c_no_overwrite :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) write |-> written_q - c_taken_q < DEPTH)
  else $error("mrm_sched_evbuf %m: write over an event the correlator still needs");

  a_k_no_overwrite :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) write |-> written_q - k_taken_q < DEPTH)
  else $error("mrm_sched_evbuf %m: write over an event the checker still needs");

  // Every event once and in order
  a_c_written :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) c_take && !flush |-> c_taken_q < written_q)
  else $error("mrm_sched_evbuf %m: correlator took event %0d of %0d written", c_taken_q, written_q);

  a_k_written :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) k_take && !flush |-> k_taken_q < written_q)
  else $error("mrm_sched_evbuf %m: checker took event %0d of %0d written", k_taken_q, written_q);

  a_c_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      c_take && !flush |-> c_event == shadow_q[c_taken_q%SHADOW])
  else $error("mrm_sched_evbuf %m: correlator event %0d differs from the one written", c_taken_q);

  a_k_in_order :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      k_take && !flush |-> k_event == shadow_q[k_taken_q%SHADOW])
  else $error("mrm_sched_evbuf %m: checker event %0d differs from the one written", k_taken_q);

  // Written events are offered soon
  a_c_offered :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) c_wait_q < WAIT_LIMIT)
  else $error("mrm_sched_evbuf %m: correlator event waits %0d cycles", c_wait_q);

  a_k_offered :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) k_wait_q < WAIT_LIMIT)
  else $error("mrm_sched_evbuf %m: checker event waits %0d cycles", k_wait_q);

  // Mark every entry stale at a job end or reset. A write of the next job or
  // of zero makes an entry clean again, and the scrub must leave none stale
  // within DEPTH cycles plus one for each event written by the next job.
  localparam int SINCE_LIMIT = 4 * DEPTH;

  logic             job_write;
  logic [DEPTH-1:0] stale_q;
  logic [DEPTH-1:0] stale_next;
  int               since_q;

  assign job_write = wr_en && !flush;

  always_comb begin
    stale_next = flush ? '1 : stale_q;
    if (ram_wr_en) stale_next[ram_wr_addr] = !job_write && (ram_wr_data != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '1;
      since_q <= 0;
    end else begin
      stale_q <= stale_next;
      since_q <= flush ? 0 : (since_q < SINCE_LIMIT ? since_q + 1 : since_q);
    end
  end

  // Scrub writes zero and never an entry that the next job has written
  a_scrub_zero :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ram_wr_en && !job_write |-> ram_wr_data == '0)
  else $error("mrm_sched_evbuf %m: scrub wrote %h", ram_wr_data);

  a_scrub_ahead :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ram_wr_en && !job_write && !flush |-> int'(ram_wr_addr) >= written_q)
  else
    $error(
        "mrm_sched_evbuf %m: scrub wrote entry %0d below the %0d events of the job",
        ram_wr_addr,
        written_q
    );

  // No stale entry after the bound
  a_scrub_done :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      since_q >= DEPTH + written_q || since_q >= 2 * DEPTH |-> stale_q == '0)
  else
    $error(
        "mrm_sched_evbuf %m: %0d entries stale %0d cycles after the job end",
        $countones(
            stale_q
        ),
        since_q
    );

  // The read data register holds zero after the first scrub read
  a_scrub_read :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      since_q == 3 && written_q == 0 |-> ram_rd_data == '0)
  else $error("mrm_sched_evbuf %m: read data %h after the job end", ram_rd_data);

  // Follow the word at the output of each macro row. The macro form holds a
  // write for a cycle, and a read of that entry is forwarded and leaves the
  // macro unread. Any other read loads the entry as of the writes before it.
  localparam int ROWS = ROWS_IN_RAM;
  localparam int RESET_READ_BACK_LIMIT = 3 * DEPTH + 4;

  logic [         ROWS-1:0] row_dirty_q;
  logic                     last_wr_en_q;
  logic [$clog2(DEPTH)-1:0] last_wr_addr_q;
  logic                     macro_read;
  logic                     flushed_q;

  assign macro_read = ram_rd_en &&
      !(MACRO_FORM && last_wr_en_q && last_wr_addr_q == ram_rd_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_dirty_q  <= '1;
      last_wr_en_q <= 1'b0;
      flushed_q    <= 1'b0;
    end else begin
      last_wr_en_q <= ram_wr_en;
      if (flush) begin
        row_dirty_q <= '1;
        flushed_q   <= 1'b1;
      end else if (macro_read) begin
        row_dirty_q[int'(ram_rd_addr)/ROW_DEPTH] <= stale_q[ram_rd_addr];
      end
    end
  end

  always_ff @(posedge clk) begin
    last_wr_addr_q <= ram_wr_addr;
  end

  // Once the scrub reports done, no entry and no macro row output holds an
  // ended job's event, and it does so within the bound
  a_row_clean :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      scrub_done |-> row_dirty_q == '0 && stale_q == '0)
  else $error("mrm_sched_evbuf %m: done with macro rows %b and %0d entries stale", row_dirty_q,
              $countones(stale_q));

  // A row that the buffer counts as read back holds no ended job's event
  a_row_due :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      (row_dirty_q & ~row_due) == '0)
  else $error("mrm_sched_evbuf %m: macro rows %b counted as read back hold an ended job's word",
              row_dirty_q & ~row_due);

  a_scrub_done_bound :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      since_q >= (flushed_q ? 2 * DEPTH : RESET_READ_BACK_LIMIT) |-> scrub_done)
  else $error("mrm_sched_evbuf %m: scrub not done %0d cycles after the job end", since_q);

  // The producer's first event after a job end reaches the buffer no earlier
  // than the third cycle, so every row is read back by the fourth
  a_first_write_late :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      flushed_q && since_q < 2 |-> !job_write)
  else $error("mrm_sched_evbuf %m: event written %0d cycles after the job end", since_q);

  a_row_early :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      flushed_q && !flush && since_q == 3 |-> row_dirty_q == '0)
  else $error("mrm_sched_evbuf %m: macro rows %b not read back after the job end", row_dirty_q);

  // Both queues hold only zero after a job end or reset
  logic queue_clear;
  logic cleared_q;

  always_comb begin
    queue_clear = 1'b1;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (c_queue_memory[entry] != '0 || k_queue_memory[entry] != '0) queue_clear = 1'b0;
    end
  end

  always @(posedge clk) cleared_q <= flush || !rst_n;

  a_queue_clear :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) cleared_q |-> queue_clear)
  else $error("mrm_sched_evbuf %m: a read queue keeps an event after the job end");

  c_scrub_done :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      since_q == DEPTH + written_q && written_q > 0 && stale_q == '0);

  c_full :
  cover property (@(posedge clk) disable iff (!reset_seen || !rst_n) written_q - k_taken_q == DEPTH);

endmodule
