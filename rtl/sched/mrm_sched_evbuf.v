// Pulse event buffer

module mrm_sched_evbuf #(
    parameter integer DEPTH     = 256,
    parameter integer FLOP_ROWS = 1
) (
    clk,
    rst_n,
    flush,
    issue_ptr,
    room,
    wr_en,
    wr_data,
    c_valid,
    c_ready,
    c_event,
    k_valid,
    k_ready,
    k_event
);

  `include "mrm_defs.vh"
  `include "mrm_ram_macros.vh"

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer PTR_W = ADDR_W + 1;
  localparam integer QUEUE_DEPTH = 4;
  localparam [3:0] QUEUE_LIMIT = 4'd4;
  localparam integer QUEUE_COUNT_W = 3;
  localparam integer READERS = 2;
  localparam integer CORR = 0;
  localparam integer CHK = 1;

  // Read back the rows that the RAM wrapper builds. A RAM in flops has one
  // read register, and more rows there only add reads, which lets a proof
  // reach two rows at a small depth.
  localparam integer RAM_FORCE_MACROS = 0;
  localparam integer RAM_IN_FLOPS = mrm_ram_in_flops(DEPTH, MRM_EV_W, RAM_FORCE_MACROS);
  localparam integer RAM_ROW_DEPTH = mrm_ram_row_depth(1, DEPTH, MRM_EV_W, RAM_FORCE_MACROS);
  localparam integer ROW_DEPTH = (RAM_IN_FLOPS != 0) ? RAM_ROW_DEPTH / FLOP_ROWS : RAM_ROW_DEPTH;
  localparam integer ROWS = (DEPTH + ROW_DEPTH - 1) / ROW_DEPTH;
  localparam integer ROW_ADDR_W = $clog2(ROW_DEPTH);
  localparam integer LAST_ROW = ROWS - 1;
  localparam [ADDR_W-1:0] LAST_ROW_BASE = LAST_ROW[ADDR_W-1:0] << ROW_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [PTR_W-1:0] issue_ptr;
  output wire room;
  input wire wr_en;
  input wire [MRM_EV_W-1:0] wr_data;
  output wire c_valid;
  input wire c_ready;
  output wire [MRM_EV_W-1:0] c_event;
  output wire k_valid;
  input wire k_ready;
  output wire [MRM_EV_W-1:0] k_event;

  reg  [        PTR_W-1:0] wr_ptr_q;
  reg  [        PTR_W-1:0] fetch_ptr_q     [0:READERS-1];
  reg  [        PTR_W-1:0] consume_ptr_q   [0:READERS-1];
  reg  [      READERS-1:0] inflight_q;
  reg                      priority_q;
  wire [      READERS-1:0] want;
  wire [      READERS-1:0] grant;
  wire [      READERS-1:0] out_valid;
  wire [      READERS-1:0] out_ready;
  // Read only by the bound checker, which asserts that a fetch always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      READERS-1:0] queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     MRM_EV_W-1:0] out_event       [0:READERS-1];
  wire [QUEUE_COUNT_W-1:0] queue_count     [0:READERS-1];
  wire [        PTR_W-1:0] behind          [0:READERS-1];
  wire                     rd_en;
  wire [       ADDR_W-1:0] rd_addr;
  wire [     MRM_EV_W-1:0] rd_data;
  wire                     job_write;
  wire                     ram_wr_en;
  wire [       ADDR_W-1:0] ram_wr_addr;
  wire [     MRM_EV_W-1:0] ram_wr_data;

  // Scrub state
  reg  [        PTR_W-1:0] scrub_ptr_q;
  wire                     scrub_active;
  wire                     scrub_step;
  wire                     scrub_read;
  reg  [       ADDR_W-1:0] scrub_read_addr;

  // Row read-back state
  reg  [         ROWS-1:0] row_due_q;
  reg  [         ROWS-1:0] row_written_q;
  wire                     rd_collide;
  wire [         ROWS-1:0] row_write;
  wire [         ROWS-1:0] row_ready;
  wire [         ROWS-1:0] row_read;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     scrub_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_ready[CORR] = c_ready;
  assign out_ready[CHK]  = k_ready;

  genvar reader;
  generate
    for (reader = 0; reader < READERS; reader = reader + 1) begin : g_reader
      // Fetch when data is written and the queue has a free entry for it.
      // One RAM read port serves both readers, and the reservation means that
      // returned data never needs a stall.
      assign want[reader] = (fetch_ptr_q[reader] != wr_ptr_q) &&
          ({1'b0, queue_count[reader]} + {{QUEUE_COUNT_W{1'b0}}, inflight_q[reader]} <
           QUEUE_LIMIT);
      assign behind[reader] = issue_ptr - consume_ptr_q[reader];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fetch_ptr_q[reader]   <= {PTR_W{1'b0}};
          consume_ptr_q[reader] <= {PTR_W{1'b0}};
          inflight_q[reader]    <= 1'b0;
        end else if (flush) begin
          fetch_ptr_q[reader]   <= {PTR_W{1'b0}};
          consume_ptr_q[reader] <= {PTR_W{1'b0}};
          inflight_q[reader]    <= 1'b0;
        end else begin
          inflight_q[reader] <= grant[reader];
          if (grant[reader]) begin
            fetch_ptr_q[reader] <= fetch_ptr_q[reader] + 1'b1;
          end
          if (out_valid[reader] && out_ready[reader]) begin
            consume_ptr_q[reader] <= consume_ptr_q[reader] + 1'b1;
          end
        end
      end

      mrm_fifo #(
          .DEPTH     (QUEUE_DEPTH),
          .WIDTH     (MRM_EV_W),
          .CLEAR_DATA(1)
      ) queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (inflight_q[reader] && !flush),
          .in_ready (queue_ready[reader]),
          .in_data  (rd_data),
          .out_valid(out_valid[reader]),
          .out_ready(out_ready[reader]),
          .out_data (out_event[reader]),
          .count    (queue_count[reader])
      );
    end
  endgenerate

  // Alternate the read port when both readers want it
  assign grant[CORR] = !flush && want[CORR] && (!want[CHK] || !priority_q);
  assign grant[CHK] = !flush && want[CHK] && (!want[CORR] || priority_q);
  assign rd_en = (|grant) || scrub_read;
  assign rd_addr = grant[CORR] ? fetch_ptr_q[CORR][ADDR_W-1:0] :
      want[CHK] ? fetch_ptr_q[CHK][ADDR_W-1:0] : scrub_read_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= 1'b0;
    end else if (&want) begin
      priority_q <= ~priority_q;
    end
  end

  // Count written events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
    end else if (flush) begin
      wr_ptr_q <= {PTR_W{1'b0}};
    end else if (wr_en) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  // Zero the whole RAM after every job end and reset, one entry a cycle.
  // Job writes keep the port and the scrub steps over the entries they fill,
  // so the scrub never overwrites an event of the job that follows.
  assign job_write = wr_en && !flush;
  assign scrub_active = !scrub_ptr_q[ADDR_W];
  assign scrub_step = scrub_active && (!job_write || scrub_ptr_q == wr_ptr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_ptr_q <= {PTR_W{1'b0}};
    end else if (flush) begin
      scrub_ptr_q <= {PTR_W{1'b0}};
    end else if (scrub_step) begin
      scrub_ptr_q <= scrub_ptr_q + 1'b1;
    end
  end

  // Share the write port. The job end cycle has no job write, so it zeroes
  // the first entry of the last macro row, which the sweep reaches last.
  assign ram_wr_en = job_write || scrub_active || flush;
  assign ram_wr_addr = job_write ? wr_ptr_q[ADDR_W-1:0] :
      flush ? LAST_ROW_BASE : scrub_ptr_q[ADDR_W-1:0];
  assign ram_wr_data = wr_data & {MRM_EV_W{job_write}};

  // Each macro row keeps the word of its last read at its output. After a
  // job end or reset, a row is clean once a read reaches it, because every
  // entry that a reader fetches holds the next job's event. In a cycle that
  // neither reader wants, read a row still due at its first entry once that
  // entry holds zero or an event of the next job. A read that the wrapper
  // forwards from its write stage (rd_collide) leaves the macro unread, so
  // it does not count and the row is read again.
  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ADDR_W-1:0] INDEX = row;
      localparam [ADDR_W-1:0] BASE = INDEX << ROW_ADDR_W;

      assign row_write[row] = ram_wr_en && (ram_wr_addr == BASE);
      assign row_ready[row] = row_due_q[row] && row_written_q[row];
      assign row_read[row]  = rd_en && !rd_collide && ((rd_addr >> ROW_ADDR_W) == INDEX);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_due_q     <= {ROWS{1'b1}};
      row_written_q <= {ROWS{1'b0}};
    end else begin
      row_due_q     <= flush ? {ROWS{1'b1}} : row_due_q & ~row_read;
      row_written_q <= (flush ? {ROWS{1'b0}} : row_written_q) | row_write;
    end
  end

  // Pick the highest ready row
  integer index;
  always @(*) begin
    scrub_read_addr = {ADDR_W{1'b0}};
    for (index = 0; index < ROWS; index = index + 1) begin
      if (row_ready[index]) begin
        scrub_read_addr = index[ADDR_W-1:0] << ROW_ADDR_W;
      end
    end
  end

  assign scrub_read = !(|want) && (|row_ready);
  assign scrub_done = !scrub_active && !(|row_due_q);

  mrm_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (MRM_EV_W),
      .FORCE_MACROS(RAM_FORCE_MACROS)
  ) ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .forward(rd_collide)
  );

  // Stall the producer when either reader is a whole buffer behind. Room is
  // counted against consumed events, not fetched ones.
  assign room = !behind[CORR][ADDR_W] && !behind[CHK][ADDR_W];

  assign c_valid = out_valid[CORR];
  assign c_event = out_event[CORR];
  assign k_valid = out_valid[CHK];
  assign k_event = out_event[CHK];

endmodule
