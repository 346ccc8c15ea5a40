// Correlator and checker read-port stubs

module mrm_dma_src_stub #(
    parameter int LANES  = 128,
    parameter int ROW_W  = 3,
    parameter int LANE_W = $clog2(LANES)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              seq_rec_valid,
    input  logic              dma_rec_ready,
    input  logic              seq_rec_snap,
    input  logic              seq_rec_met,
    input  logic [     511:0] seq_rec_data,
    input  logic              dma_rd_req,
    input  logic [ ROW_W-1:0] dma_rd_row,
    input  logic [LANE_W-1:0] dma_rd_lane,
    output logic              cor_lane_valid,
    output logic [      25:0] cor_lane_i,
    output logic [      25:0] cor_lane_q,
    input  logic              dma_met_req,
    input  logic [       7:0] dma_met_idx,
    output logic              chk_met_valid,
    output logic [      63:0] chk_met_data
);

  import mrm_dma_tb_pkg::*;

  localparam int MAX_LATENCY = 8;

  int          cor_latency;
  int          met_latency;
  int          dma_responses = 0;
  int          met_responses = 0;
  logic [63:0] key = 64'd0;

  // Request delay lines; stage k holds a request made k + 1 cycles ago
  logic        cor_stage_valid   [MAX_LATENCY];
  int          cor_stage_lag     [MAX_LATENCY];
  logic        met_stage_valid   [MAX_LATENCY];
  logic [ 7:0] met_stage_idx     [MAX_LATENCY];

  initial begin
    if (!$value$plusargs("cor_lat=%d", cor_latency)) cor_latency = 1;
    if (!$value$plusargs("met_lat=%d", met_latency)) met_latency = 2;
    if (cor_latency < 1 || cor_latency > MAX_LATENCY || met_latency < 1 ||
        met_latency > MAX_LATENCY)
      $fatal(1, "stub latency out of range");
  end

  always @(posedge clk or negedge rst_n) begin
    logic       cor_now_valid;
    int         cor_now_lag;
    logic       cor_out_valid;
    int         cor_out_lag;
    logic       met_out_valid;
    logic [7:0] met_out_idx;
    if (!rst_n) begin
      for (int stage = 0; stage < MAX_LATENCY; stage++) begin
        cor_stage_valid[stage] = 1'b0;
        met_stage_valid[stage] = 1'b0;
      end
      cor_lane_valid <= 1'b0;
      chk_met_valid  <= 1'b0;
    end else begin
      // Take the job whose CIR and metrics are read next
      if (seq_rec_valid && dma_rec_ready && (seq_rec_snap || seq_rec_met))
        key = record_key(seq_rec_data);

      cor_now_valid = dma_rd_req;
      cor_now_lag   = LANES * int'(dma_rd_row) + int'(dma_rd_lane);

      // Answer the request that has waited its latency
      if (cor_latency == 1) begin
        cor_out_valid = cor_now_valid;
        cor_out_lag   = cor_now_lag;
      end else begin
        cor_out_valid = cor_stage_valid[cor_latency-2];
        cor_out_lag   = cor_stage_lag[cor_latency-2];
      end
      if (met_latency == 1) begin
        met_out_valid = dma_met_req;
        met_out_idx   = dma_met_idx;
      end else begin
        met_out_valid = met_stage_valid[met_latency-2];
        met_out_idx   = met_stage_idx[met_latency-2];
      end

      for (int stage = MAX_LATENCY - 1; stage > 0; stage--) begin
        cor_stage_valid[stage] = cor_stage_valid[stage-1];
        cor_stage_lag[stage]   = cor_stage_lag[stage-1];
        met_stage_valid[stage] = met_stage_valid[stage-1];
        met_stage_idx[stage]   = met_stage_idx[stage-1];
      end
      cor_stage_valid[0] = cor_now_valid;
      cor_stage_lag[0]   = cor_now_lag;
      met_stage_valid[0] = dma_met_req;
      met_stage_idx[0]   = dma_met_idx;

      // Drive the correlator's lane port; idle cycles carry junk
      cor_lane_valid <= cor_out_valid;
      if (cor_out_valid) begin
        cor_lane_i <= cir_value(key, cor_out_lag, 1'b0);
        cor_lane_q <= cir_value(key, cor_out_lag, 1'b1);
        dma_responses++;
      end else begin
        cor_lane_i <= 26'($urandom);
        cor_lane_q <= 26'($urandom);
      end

      // Drive the metrics port
      chk_met_valid <= met_out_valid;
      if (met_out_valid) begin
        chk_met_data <= met_beat(key, int'(met_out_idx));
        met_responses++;
      end else begin
        chk_met_data <= {$urandom, $urandom};
      end
    end
  end

endmodule
