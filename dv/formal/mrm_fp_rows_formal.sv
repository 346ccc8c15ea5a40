// First-path row spacing proof harness

module mrm_fp_rows_formal (
    input logic          clk,
    input logic          rst_n,
    input logic [1023:0] seq_desc,
    input logic          seq_arm,
    input logic          seq_end,
    input logic          cor_wb_valid,
    input logic [   2:0] cor_wb_row,
    input logic          cor_done,
    input logic          cor_rd_valid,
    input logic          cor_rd_tag,
    input logic [   2:0] cor_rd_row
);

  `include "mrm_defs.vh"

  localparam int Lanes = 128;
  localparam int Groups = Lanes / MRM_FP_PAR;
  localparam int WbGap = Lanes / MRM_FP_PAR;
  localparam int RowBits = Lanes * 26;

  logic fp_rd_req;
  logic [2:0] fp_rd_row;
  logic row_load;
  logic row_busy;
  logic last_group;
  logic outstanding;
  logic wb_take;
  logic rd_take;
  logic reader_rd_req;
  logic span_rd_req;
  logic span_take;

  mrm_fp #(
      .WMAX (1024),
      .LANES(Lanes)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_desc        (seq_desc),
      .seq_arm         (seq_arm),
      .seq_end         (seq_end),
      .seq_fp_gen      (4'd0),
      .ing_bind        (1'b0),
      .reg_fp_tpl_we   (1'b0),
      .reg_fp_tpl_idx  (4'd0),
      .reg_fp_tpl_wdata(8'd0),
      .reg_fp_commit   (1'b0),
      .fp_tpl          (),
      .fp_gen_active   (),
      .fp_gen_committed(),
      .fp_pending      (),
      .fp_building     (),
      .cor_wb_valid    (cor_wb_valid),
      .cor_wb_row      (cor_wb_row),
      .cor_wb_i        ({RowBits{1'b0}}),
      .cor_wb_q        ({RowBits{1'b0}}),
      .cor_done        (cor_done),
      .cor_rd_valid    (cor_rd_valid),
      .cor_rd_tag      (cor_rd_tag),
      .cor_rd_row      (cor_rd_row),
      .cor_rd_i        ({RowBits{1'b0}}),
      .cor_rd_q        ({RowBits{1'b0}}),
      .fp_rd_req       (fp_rd_req),
      .fp_rd_row       (fp_rd_row),
      .fp_place_valid  (),
      .fp_place_found  (),
      .fp_place_lag    (),
      .fp_done         (),
      .fp_no_path      (),
      .fp_lag          (),
      .fp_q10          (),
      .fp_peak_lag     (),
      .fp_floor        (),
      .fp_thr          (),
      .fp_busy         ()
  );

  assign row_load = dut.reader.row_load;
  assign row_busy = dut.reader.row_busy_q;
  assign last_group = dut.reader.group_q == 5'(Groups - 1);
  assign outstanding = dut.reader.outstanding_q;
  assign wb_take = dut.reader.wb_take;
  assign rd_take = dut.reader.rd_take;
  assign reader_rd_req = dut.reader_rd_req;
  assign span_rd_req = dut.span_rd_req;
  assign span_take = dut.span.take;

  // Start in reset. Later resets are free.
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Arm only valid jobs and hold their descriptor to the job end. The
  // sequencer ends a job with an INVALID WINDOW before it arms, and
  // mrm_seq_desc proves the descriptor frozen while the job runs. seq_arm
  // falls only with seq_end and is low in that cycle.
  logic          arm_q = 1'b0;
  logic [1023:0] desc_q;
  logic [  10:0] window;
  assign window = seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W];
  always_ff @(posedge clk) begin
    arm_q  <= seq_arm && rst_n;
    desc_q <= seq_desc;
  end
  always_comb begin
    if (!first_q && rst_n) begin
      assume (!(seq_arm && seq_end));
      assume (!arm_q || seq_arm || seq_end);
      assume (!(seq_arm && arm_q) || seq_desc == desc_q);
      assume (!seq_arm || (window[6:0] == 7'd0 && window >= 11'd256 && window <= 11'd1024));
    end
  end

  // Space the write-back rows by at least LANES / MRM_FP_PAR cycles, as
  // mrm_corr_wb_space proves for the correlator. A reset frees the next
  // row.
  logic [5:0] wb_age_q = 6'(WbGap);
  always_ff @(posedge clk) begin
    if (!rst_n) wb_age_q <= 6'(WbGap);
    else if (cor_wb_valid) wb_age_q <= 6'd1;
    else if (wb_age_q < 6'(WbGap)) wb_age_q <= wb_age_q + 6'd1;
  end
  always_comb if (cor_wb_valid) assume (wb_age_q >= 6'(WbGap));

  // Answer fp's row reads two cycles after the request, with its row, or
  // drop them, as mrm_corr_answer proves. Answers to the DMA carry tag 1
  // and come at any time.
  logic       req1_q = 1'b0;
  logic       req2_q = 1'b0;
  logic       req1_span_q = 1'b0;
  logic       req2_span_q = 1'b0;
  logic       req1_reader_q = 1'b0;
  logic       req2_reader_q = 1'b0;
  logic [2:0] req1_row_q;
  logic [2:0] req2_row_q;
  always_ff @(posedge clk) begin
    req1_q     <= fp_rd_req;
    req2_q     <= req1_q;
    req1_row_q <= fp_rd_row;
    req2_row_q <= req1_row_q;
  end
  always_comb if (cor_rd_valid && !cor_rd_tag) assume (req2_q && cor_rd_row == req2_row_q);

  // Note which requester each read came from
  always_ff @(posedge clk) begin
    req1_span_q   <= span_rd_req;
    req2_span_q   <= req1_span_q;
    req1_reader_q <= reader_rd_req;
    req2_reader_q <= req1_reader_q;
  end

  // Check the reader's rules
  always_comb begin
    if (!first_q && rst_n) begin
      a_row_free : assert (!(row_load && row_busy) || last_group);
      a_no_request_at_load : assert (!(fp_rd_req && row_load));
      a_one_read : assert (!reader_rd_req || !outstanding);
    end
  end

  // Check the shared read port
  always_comb begin
    if (!first_q && rst_n) begin
      a_one_requester : assert (!(reader_rd_req && span_rd_req));
      a_reader_own_answer : assert (!(rd_take && req2_span_q));
      a_span_own_answer : assert (!(span_take && req2_reader_q));
    end
  end

  // Reach a write-back row and a read row behind a busy row
  always_ff @(posedge clk) begin
    if (!first_q && rst_n) begin
      c_wb_at_last_group : cover (wb_take && row_busy && last_group);
      c_read_after_read : cover (rd_take && dut.reader.rows_in_q == 4'd1);
    end
  end

endmodule
