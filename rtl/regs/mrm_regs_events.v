// Interrupts and event counters

module mrm_regs_events (
    clk,
    rst_n,
    irq_clear,
    irq_enable_we,
    irq_enable_wdata,
    irq,
    irq_status,
    irq_enable,
    err_valid,
    err_seq,
    err_kind,
    seq_cnt_frames,
    seq_cnt_ignored,
    seq_cnt_in_job,
    seq_cnt_missed,
    seq_irq_verdict,
    seq_irq_missed,
    dma_irq_rec_written,
    dma_irq_block_done,
    dma_irq_err,
    dma_err_seq,
    dma_err_kind,
    ing_sat_inc,
    cnt_frames,
    cnt_ignored,
    cnt_in_job,
    cnt_missed,
    cnt_records,
    cnt_sat
);

  `include "mrm_defs.vh"

  input wire clk;
  input wire rst_n;

  // Register writes
  input wire [MRM_IRQ_W-1:0] irq_clear;
  input wire irq_enable_we;
  input wire [MRM_IRQ_W-1:0] irq_enable_wdata;

  // Interrupt state
  output wire irq;
  output wire [MRM_IRQ_W-1:0] irq_status;
  output wire [MRM_IRQ_W-1:0] irq_enable;
  output wire err_valid;
  output wire [MRM_SEQ_W-1:0] err_seq;
  output wire [MRM_DMA_KIND_W-1:0] err_kind;

  // Event pulses
  input wire seq_cnt_frames;
  input wire seq_cnt_ignored;
  input wire seq_cnt_in_job;
  input wire seq_cnt_missed;
  input wire seq_irq_verdict;
  input wire seq_irq_missed;
  input wire dma_irq_rec_written;
  input wire dma_irq_block_done;
  input wire dma_irq_err;
  input wire [MRM_SEQ_W-1:0] dma_err_seq;
  input wire [MRM_DMA_KIND_W-1:0] dma_err_kind;
  input wire [MRM_SAT_INC_W-1:0] ing_sat_inc;

  // Counts
  output wire [MRM_COUNTER_W-1:0] cnt_frames;
  output wire [MRM_COUNTER_W-1:0] cnt_ignored;
  output wire [MRM_COUNTER_W-1:0] cnt_in_job;
  output wire [MRM_COUNTER_W-1:0] cnt_missed;
  output wire [MRM_COUNTER_W-1:0] cnt_records;
  output wire [MRM_COUNTER_W-1:0] cnt_sat;

  reg  [     MRM_IRQ_W-1:0] irq_status_q;
  reg  [     MRM_IRQ_W-1:0] irq_enable_q;
  reg                       err_valid_q;
  reg  [     MRM_SEQ_W-1:0] err_seq_q;
  reg  [MRM_DMA_KIND_W-1:0] err_kind_q;

  wire [     MRM_IRQ_W-1:0] irq_events;
  wire                      err_capture;

  // Gather interrupt sources
  assign irq_events[MRM_IRQ_REC_WRITTEN] = dma_irq_rec_written;
  assign irq_events[MRM_IRQ_VERDICT] = seq_irq_verdict;
  assign irq_events[MRM_IRQ_DMA_ERR] = dma_irq_err;
  assign irq_events[MRM_IRQ_MISSED] = seq_irq_missed;
  assign irq_events[MRM_IRQ_BLOCK_DONE] = dma_irq_block_done;

  // Let a set win over a clear in the same cycle, so that no event is lost
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {MRM_IRQ_W{1'b0}};
      irq_enable_q <= {MRM_IRQ_W{1'b0}};
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      if (irq_enable_we) begin
        irq_enable_q <= irq_enable_wdata;
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);
  assign irq_status = irq_status_q;
  assign irq_enable = irq_enable_q;

  // Capture first error after clear
  assign err_capture = dma_irq_err &&
      (!irq_status_q[MRM_IRQ_DMA_ERR] || irq_clear[MRM_IRQ_DMA_ERR]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_seq_q   <= {MRM_SEQ_W{1'b0}};
      err_kind_q  <= {MRM_DMA_KIND_W{1'b0}};
    end else if (err_capture) begin
      err_valid_q <= 1'b1;
      err_seq_q   <= dma_err_seq;
      err_kind_q  <= dma_err_kind;
    end else if (irq_clear[MRM_IRQ_DMA_ERR]) begin
      err_valid_q <= 1'b0;
      err_seq_q   <= {MRM_SEQ_W{1'b0}};
      err_kind_q  <= {MRM_DMA_KIND_W{1'b0}};
    end
  end

  assign err_valid = err_valid_q;
  assign err_seq   = err_seq_q;
  assign err_kind  = err_kind_q;

  // Count events
  mrm_regs_counter #(
      .INC_W(1)
  ) frames_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (seq_cnt_frames),
      .count(cnt_frames)
  );

  mrm_regs_counter #(
      .INC_W(1)
  ) ignored_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (seq_cnt_ignored),
      .count(cnt_ignored)
  );

  mrm_regs_counter #(
      .INC_W(1)
  ) in_job_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (seq_cnt_in_job),
      .count(cnt_in_job)
  );

  mrm_regs_counter #(
      .INC_W(1)
  ) missed_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (seq_cnt_missed),
      .count(cnt_missed)
  );

  mrm_regs_counter #(
      .INC_W(1)
  ) records_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (dma_irq_rec_written),
      .count(cnt_records)
  );

  mrm_regs_counter #(
      .INC_W(MRM_SAT_INC_W)
  ) sat_counter (
      .clk  (clk),
      .rst_n(rst_n),
      .inc  (ing_sat_inc),
      .count(cnt_sat)
  );

endmodule
