// CIR correlator

module mrm_corr #(
    parameter LANES = 128,
    parameter WMAX  = 1024,
    parameter SWIN  = 256,
    parameter OPEN  = 128,
    parameter IDX_W = 20,
    parameter ROWS  = WMAX / LANES,
    parameter ROW_W = $clog2(ROWS)
) (
    clk,
    rst_n,
    seq_desc,
    seq_arm,
    seq_end,
    mf_valid,
    mf_sof,
    mf_idx,
    mf_i0,
    mf_q0,
    mf_i1,
    mf_q1,
    sch_c_valid,
    sch_c_ready,
    sch_c_event,
    cor_done,
    cor_overrun,
    cor_wb_valid,
    cor_wb_row,
    cor_wb_i,
    cor_wb_q,
    fp_rd_req,
    fp_rd_row,
    dma_rd_req,
    dma_rd_row,
    dma_rd_lane,
    cor_rd_valid,
    cor_rd_tag,
    cor_rd_row,
    cor_rd_i,
    cor_rd_q,
    cor_lane_valid,
    cor_lane_i,
    cor_lane_q
);

  `include "mrm_defs.vh"

  localparam integer LANE_W = $clog2(LANES);
  localparam integer KEY_W = $clog2(SWIN) + 1;
  localparam integer SAMPLE_W = 2 * MRM_MF_W;
  localparam integer INFO_W = 3 + MRM_EV_PULSE_W;
  localparam integer INFO_NEG = 0;
  localparam integer INFO_FIRST = 1;
  localparam integer START_COPIES = (LANES >= 16) ? LANES / 16 : 1;

  input wire clk;
  input wire rst_n;
  input wire [MRM_DESC_W-1:0] seq_desc;
  input wire seq_arm;
  input wire seq_end;
  input wire mf_valid;
  // The index already orders the pairs, so the start marker is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire mf_sof;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the bank address bits are used, the issue logic counts the pairs
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MRM_IDX_W-1:0] mf_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MRM_MF_W-1:0] mf_i0;
  input wire [MRM_MF_W-1:0] mf_q0;
  input wire [MRM_MF_W-1:0] mf_i1;
  input wire [MRM_MF_W-1:0] mf_q1;
  input wire sch_c_valid;
  output wire sch_c_ready;
  input wire [MRM_EV_W-1:0] sch_c_event;
  output reg cor_done;
  output reg cor_overrun;
  output wire cor_wb_valid;
  output wire [ROW_W-1:0] cor_wb_row;
  output wire [LANES*MRM_CIR_W-1:0] cor_wb_i;
  output wire [LANES*MRM_CIR_W-1:0] cor_wb_q;
  input wire fp_rd_req;
  input wire [ROW_W-1:0] fp_rd_row;
  input wire dma_rd_req;
  input wire [ROW_W-1:0] dma_rd_row;
  input wire [LANE_W-1:0] dma_rd_lane;
  output wire cor_rd_valid;
  output wire cor_rd_tag;
  output wire [ROW_W-1:0] cor_rd_row;
  output wire [LANES*MRM_CIR_W-1:0] cor_rd_i;
  output wire [LANES*MRM_CIR_W-1:0] cor_rd_q;
  output wire cor_lane_valid;
  output wire [MRM_CIR_W-1:0] cor_lane_i;
  output wire [MRM_CIR_W-1:0] cor_lane_q;

  reg                               arm_q;
  reg                               run_q;
  reg                               place_q;
  reg                               last_seen_q;
  wire                              job_start;
  wire                              clear;
  // The window is a multiple of LANES, so its low bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        MRM_D_WINDOW_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                              wr_step;
  wire                              table_empty;
  wire                              late;
  wire                              window_overrun;

  // Task pipeline
  wire                              task_valid_s1;
  wire [                 ROW_W-1:0] task_row_s1;
  wire [START_COPIES*(KEY_W-1)-1:0] task_start_s1;
  wire                              task_wb_s1;
  reg                               task_valid_s2;
  reg  [                 ROW_W-1:0] task_row_s2;
  reg                               task_wb_s2;
  wire [                INFO_W-1:0] task_info_s2;
  reg                               task_valid_s3;
  reg  [                 ROW_W-1:0] task_row_s3;
  reg                               task_wb_s3;
  reg  [                INFO_W-1:0] task_info_s3;
  reg                               task_valid_s4;
  reg  [                 ROW_W-1:0] task_row_s4;
  reg                               task_wb_s4;
  wire [        LANES*SAMPLE_W-1:0] lanes_s4;
  wire                              pipe_busy;

  // Read requests
  wire                              ext_req;
  wire [                 ROW_W-1:0] ext_req_row;
  reg                               ext_valid_q;
  reg                               ext_tag_q;
  reg  [                 ROW_W-1:0] ext_row_q;
  reg  [                LANE_W-1:0] ext_lane_q;

  // Start and end of a job
  assign job_start = seq_arm && !arm_q;
  assign clear = job_start || seq_end;
  assign window = seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q   <= 1'b0;
      run_q   <= 1'b0;
      place_q <= 1'b0;
    end else begin
      arm_q <= seq_arm;
      if (seq_end) begin
        run_q <= 1'b0;
      end else if (job_start) begin
        run_q   <= 1'b1;
        place_q <= seq_desc[MRM_D_PLACE_LSB];
      end
    end
  end

  assign wr_step = run_q && mf_valid;

  mrm_corr_issue #(
      .LANES (LANES),
      .ROWS  (ROWS),
      .OPEN  (OPEN),
      .SWIN  (SWIN),
      .IDX_W (IDX_W),
      .INFO_W(INFO_W),
      .COPIES(START_COPIES)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .run           (run_q),
      .place         (place_q),
      .row_count     (window[LANE_W+:ROW_W+1]),
      .wr_step       (wr_step),
      .ev_valid      (sch_c_valid),
      .ev_ready      (sch_c_ready),
      .ev_data       (sch_c_event),
      .empty         (table_empty),
      .late          (late),
      .window_overrun(window_overrun),
      .task_valid_s1 (task_valid_s1),
      .task_row_s1   (task_row_s1),
      .task_start_s1 (task_start_s1),
      .task_wb_s1    (task_wb_s1),
      .task_info_s2  (task_info_s2)
  );

  mrm_corr_window #(
      .LANES (LANES),
      .SWIN  (SWIN),
      .COPIES(START_COPIES)
  ) u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_valid   (wr_step),
      .wr_idx     (mf_idx[KEY_W-2:0]),
      .wr_i0      (mf_i0),
      .wr_q0      (mf_q0),
      .wr_i1      (mf_i1),
      .wr_q1      (mf_q1),
      .rd_start_s1(task_start_s1),
      .rd_neg_s2  (task_info_s2[INFO_NEG]),
      .lanes_s4   (lanes_s4)
  );

  // Carry the task to the bank update in stage 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_valid_s2 <= 1'b0;
      task_valid_s3 <= 1'b0;
      task_valid_s4 <= 1'b0;
    end else begin
      task_valid_s2 <= task_valid_s1 && !seq_end;
      task_valid_s3 <= task_valid_s2 && !seq_end;
      task_valid_s4 <= task_valid_s3 && !seq_end;
    end
  end

  always @(posedge clk) begin
    task_row_s2  <= task_row_s1;
    task_wb_s2   <= task_wb_s1;
    task_row_s3  <= task_row_s2;
    task_wb_s3   <= task_wb_s2;
    task_info_s3 <= task_info_s2;
    task_row_s4  <= task_row_s3;
    task_wb_s4   <= task_wb_s3;
  end

  // Register read requests, fp first
  assign ext_req = fp_rd_req || dma_rd_req;
  assign ext_req_row = fp_rd_req ? fp_rd_row : dma_rd_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_valid_q <= 1'b0;
    end else begin
      ext_valid_q <= ext_req;
    end
  end

  always @(posedge clk) begin
    ext_tag_q  <= !fp_rd_req;
    ext_row_q  <= ext_req_row;
    ext_lane_q <= dma_rd_lane;
  end

  mrm_corr_lanes #(
      .LANES(LANES),
      .ROWS (ROWS)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_end      (seq_end),
      .task_valid_s2(task_valid_s2),
      .task_row_s2  (task_row_s2),
      .task_valid_s3(task_valid_s3),
      .task_row_s3  (task_row_s3),
      .task_first_s3(task_info_s3[INFO_FIRST]),
      .task_valid_s4(task_valid_s4),
      .task_row_s4  (task_row_s4),
      .task_wb_s4   (task_wb_s4),
      .lanes_s4     (lanes_s4),
      .ext_row_req  (fp_rd_req),
      .ext_lane_req (dma_rd_req),
      .ext_req_row  (ext_req_row),
      .ext_req_lane (dma_rd_lane),
      .ext_valid    (ext_valid_q),
      .ext_tag      (ext_tag_q),
      .ext_row      (ext_row_q),
      .ext_lane     (ext_lane_q),
      .wb_valid     (cor_wb_valid),
      .wb_row       (cor_wb_row),
      .wb_i         (cor_wb_i),
      .wb_q         (cor_wb_q),
      .rd_valid     (cor_rd_valid),
      .rd_tag       (cor_rd_tag),
      .rd_row       (cor_rd_row),
      .rd_i         (cor_rd_i),
      .rd_q         (cor_rd_q),
      .lane_valid   (cor_lane_valid),
      .lane_i       (cor_lane_i),
      .lane_q       (cor_lane_q)
  );

  // Track the end of the frame
  assign pipe_busy = task_valid_s1 || task_valid_s2 || task_valid_s3 || task_valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen_q <= 1'b0;
      cor_done    <= 1'b0;
      cor_overrun <= 1'b0;
    end else begin
      if (clear) begin
        last_seen_q <= 1'b0;
      end else if (sch_c_valid && sch_c_ready && sch_c_event[MRM_EV_LAST_LSB]) begin
        last_seen_q <= 1'b1;
      end

      if (job_start) begin
        cor_done <= 1'b0;
      end else if (run_q && last_seen_q && table_empty && !pipe_busy) begin
        cor_done <= 1'b1;
      end

      cor_overrun <= run_q && (late || window_overrun);
    end
  end

endmodule
