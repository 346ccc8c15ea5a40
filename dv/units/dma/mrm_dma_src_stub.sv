// Correlator and checker read-port stubs

module mrm_dma_src_stub #(
    parameter int LANES = 128,
    parameter int ROW_W = 3
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                seq_rec_valid,
    input  logic                dma_rec_ready,
    input  logic                seq_rec_snap,
    input  logic                seq_rec_met,
    input  logic [       511:0] seq_rec_data,
    input  logic                dma_rd_req,
    input  logic [   ROW_W-1:0] dma_rd_row,
    output logic                cor_rd_valid,
    output logic                cor_rd_tag,
    output logic [   ROW_W-1:0] cor_rd_row,
    output logic [LANES*26-1:0] cor_rd_i,
    output logic [LANES*26-1:0] cor_rd_q,
    input  logic                dma_met_req,
    input  logic [         6:0] dma_met_idx,
    output logic                chk_met_valid,
    output logic [        63:0] chk_met_data
);

  import mrm_dma_tb_pkg::*;

  localparam int MAX_LATENCY = 8;

  int               cor_latency;
  int               met_latency;
  int               fp_pct;
  int               fp_responses = 0;
  int               dma_responses = 0;
  int               met_responses = 0;
  logic [     63:0] key = 64'd0;

  // Request delay lines; stage k holds a request made k + 1 cycles ago
  logic             cor_stage_valid   [MAX_LATENCY];
  logic             cor_stage_tag     [MAX_LATENCY];
  logic [ROW_W-1:0] cor_stage_row     [MAX_LATENCY];
  logic             met_stage_valid   [MAX_LATENCY];
  logic [      6:0] met_stage_idx     [MAX_LATENCY];

  initial begin
    if (!$value$plusargs("cor_lat=%d", cor_latency)) cor_latency = 1;
    if (!$value$plusargs("met_lat=%d", met_latency)) met_latency = 2;
    if (!$value$plusargs("fp_pct=%d", fp_pct)) fp_pct = 5;
    if (cor_latency < 1 || cor_latency > MAX_LATENCY || met_latency < 1 ||
        met_latency > MAX_LATENCY)
      $fatal(1, "stub latency out of range");
  end

  // Fill a row with the CIR pattern of the job being read out
  function automatic void fill_row(logic [63:0] row_key, int row, output logic [LANES*26-1:0] i_row,
                                   output logic [LANES*26-1:0] q_row);
    for (int lane = 0; lane < LANES; lane++) begin
      i_row[26*lane+:26] = cir_value(row_key, LANES * row + lane, 1'b0);
      q_row[26*lane+:26] = cir_value(row_key, LANES * row + lane, 1'b1);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    logic                cor_now_valid;
    logic                cor_now_tag;
    logic [   ROW_W-1:0] cor_now_row;
    logic                cor_out_valid;
    logic                cor_out_tag;
    logic [   ROW_W-1:0] cor_out_row;
    logic                met_out_valid;
    logic [         6:0] met_out_idx;
    logic [LANES*26-1:0] i_row;
    logic [LANES*26-1:0] q_row;
    if (!rst_n) begin
      for (int stage = 0; stage < MAX_LATENCY; stage++) begin
        cor_stage_valid[stage] = 1'b0;
        met_stage_valid[stage] = 1'b0;
      end
      cor_rd_valid <= 1'b0;
      cor_rd_tag <= 1'b0;
      chk_met_valid <= 1'b0;
    end else begin
      // Take the job whose CIR and metrics are read next
      if (seq_rec_valid && dma_rec_ready && (seq_rec_snap || seq_rec_met))
        key = record_key(seq_rec_data);

      // Add an fp read in a cycle that the DMA leaves free
      cor_now_valid = dma_rd_req;
      cor_now_tag   = 1'b1;
      cor_now_row   = dma_rd_row;
      if (!dma_rd_req && $urandom_range(0, 99) < fp_pct) begin
        cor_now_valid = 1'b1;
        cor_now_tag   = 1'b0;
        cor_now_row   = ROW_W'($urandom);
      end

      // Answer the request that has waited its latency
      if (cor_latency == 1) begin
        cor_out_valid = cor_now_valid;
        cor_out_tag   = cor_now_tag;
        cor_out_row   = cor_now_row;
      end else begin
        cor_out_valid = cor_stage_valid[cor_latency-2];
        cor_out_tag   = cor_stage_tag[cor_latency-2];
        cor_out_row   = cor_stage_row[cor_latency-2];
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
        cor_stage_tag[stage]   = cor_stage_tag[stage-1];
        cor_stage_row[stage]   = cor_stage_row[stage-1];
        met_stage_valid[stage] = met_stage_valid[stage-1];
        met_stage_idx[stage]   = met_stage_idx[stage-1];
      end
      cor_stage_valid[0] = cor_now_valid;
      cor_stage_tag[0]   = cor_now_tag;
      cor_stage_row[0]   = cor_now_row;
      met_stage_valid[0] = dma_met_req;
      met_stage_idx[0]   = dma_met_idx;

      // Drive the correlator port; idle and fp cycles carry junk lanes
      cor_rd_valid <= cor_out_valid;
      cor_rd_tag   <= cor_out_tag;
      cor_rd_row   <= cor_out_row;
      if (cor_out_valid && cor_out_tag) begin
        fill_row(key, int'(cor_out_row), i_row, q_row);
        dma_responses++;
      end else begin
        i_row = {LANES{26'($urandom)}};
        q_row = {LANES{26'($urandom)}};
        if (cor_out_valid) fp_responses++;
      end
      cor_rd_i <= i_row;
      cor_rd_q <= q_row;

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
