// Correlator unit testbench

module mrm_corr_tb #(
    parameter int LANES = 8,
    parameter int WMAX  = 32,
    parameter int SWIN  = 32,
    parameter int OPEN  = 16,
    parameter int IDX_W = 20
);

  `include "mrm_defs.vh"

  localparam int ROWS = WMAX / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LANE_W = $clog2(LANES);
  localparam int READ_LATENCY = 2;
  localparam int LANE_LATENCY = 3;
  localparam int MAX_SAMPLES = 1 << 20;
  localparam int MAX_PULSES = 4096;
  localparam longint ONE = 64'd1 << 30;
  localparam int WB_GAP = (LANES > MRM_FP_PAR) ? LANES / MRM_FP_PAR : 1;

  // Frame description
  typedef struct {
    string name;
    int    window;
    int    spacing;
    int    seg_len[2];
    int    segments;
    int    gap;
    int    offset;
    int    drift;
    bit    place;
    bit    expect_overrun;
    int    late_pulse;
    int    valid_gap_pct;
    int    hold_pct;
    int    burst;
    int    burst_spacing;
    int    wb_every;
    int    jitter;
    int    lead;
  } frame_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b1;
  logic   [     MRM_DESC_W-1:0] seq_desc = '0;
  logic                         seq_arm = 1'b0;
  logic                         seq_end = 1'b0;
  logic                         mf_valid = 1'b0;
  logic                         mf_sof = 1'b0;
  logic   [      MRM_IDX_W-1:0] mf_idx = '0;
  logic   [       MRM_MF_W-1:0] mf_i0 = '0;
  logic   [       MRM_MF_W-1:0] mf_q0 = '0;
  logic   [       MRM_MF_W-1:0] mf_i1 = '0;
  logic   [       MRM_MF_W-1:0] mf_q1 = '0;
  logic                         sch_c_valid = 1'b0;
  logic                         sch_c_ready;
  logic   [       MRM_EV_W-1:0] sch_c_event = '0;
  logic                         cor_done;
  logic                         cor_overrun;
  logic                         cor_wb_valid;
  logic   [          ROW_W-1:0] cor_wb_row;
  logic   [LANES*MRM_CIR_W-1:0] cor_wb_i;
  logic   [LANES*MRM_CIR_W-1:0] cor_wb_q;
  logic                         fp_rd_req = 1'b0;
  logic   [          ROW_W-1:0] fp_rd_row = '0;
  logic                         dma_rd_req = 1'b0;
  logic   [          ROW_W-1:0] dma_rd_row = '0;
  logic   [         LANE_W-1:0] dma_rd_lane = '0;
  logic                         cor_rd_valid;
  logic                         cor_rd_tag;
  logic   [          ROW_W-1:0] cor_rd_row;
  logic   [LANES*MRM_CIR_W-1:0] cor_rd_i;
  logic   [LANES*MRM_CIR_W-1:0] cor_rd_q;
  logic                         cor_lane_valid;
  logic   [      MRM_CIR_W-1:0] cor_lane_i;
  logic   [      MRM_CIR_W-1:0] cor_lane_q;

  // Reference state
  int                           sample_i           [MAX_SAMPLES];
  int                           sample_q           [MAX_SAMPLES];
  int                           pulse_pos          [ MAX_PULSES];
  bit                           pulse_neg          [ MAX_PULSES];
  int                           pulse_seg          [ MAX_PULSES];
  int                           pulse_count;
  int                           slips;
  int                           forward_hits;
  int                           span;
  int                           expect_i           [       WMAX];
  int                           expect_q           [       WMAX];
  int                           seg1_i             [       WMAX];
  int                           seg1_q             [       WMAX];
  bit                           wb_seen            [       ROWS];
  int                           wb_rows_seen       [       ROWS];
  int                           partial_i          [  LANES];
  int                           partial_q          [  LANES];

  int                           errors = 0;
  int                           checks = 0;
  int                           frames_run = 0;
  int                           event_ptr;
  int                           sample_ptr;
  bit                           feeding;
  bit                           overrun_seen;
  bit                           accepted;
  frame_t                       frame;
  int                           cycle = 0;
  bit                           arm_q;
  bit                           end_q;
  bit                           wb_closed;
  int                           wb_count;
  int                           wb_last_cycle;
  int                           wb_gap_min;
  int                           lane_lags          [       $];
  int                           lane_due           [       $];
  int                           lane_checks = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  mrm_corr #(
      .LANES(LANES),
      .WMAX (WMAX),
      .SWIN (SWIN),
      .OPEN (OPEN),
      .IDX_W(IDX_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_desc      (seq_desc),
      .seq_arm       (seq_arm),
      .seq_end       (seq_end),
      .mf_valid      (mf_valid),
      .mf_sof        (mf_sof),
      .mf_idx        (mf_idx),
      .mf_i0         (mf_i0),
      .mf_q0         (mf_q0),
      .mf_i1         (mf_i1),
      .mf_q1         (mf_q1),
      .sch_c_valid   (sch_c_valid),
      .sch_c_ready   (sch_c_ready),
      .sch_c_event   (sch_c_event),
      .cor_done      (cor_done),
      .cor_overrun   (cor_overrun),
      .cor_wb_valid  (cor_wb_valid),
      .cor_wb_row    (cor_wb_row),
      .cor_wb_i      (cor_wb_i),
      .cor_wb_q      (cor_wb_q),
      .fp_rd_req     (fp_rd_req),
      .fp_rd_row     (fp_rd_row),
      .dma_rd_req    (dma_rd_req),
      .dma_rd_row    (dma_rd_row),
      .dma_rd_lane   (dma_rd_lane),
      .cor_rd_valid  (cor_rd_valid),
      .cor_rd_tag    (cor_rd_tag),
      .cor_rd_row    (cor_rd_row),
      .cor_rd_i      (cor_rd_i),
      .cor_rd_q      (cor_rd_q),
      .cor_lane_valid(cor_lane_valid),
      .cor_lane_i    (cor_lane_i),
      .cor_lane_q    (cor_lane_q)
  );

  function automatic int sext26(logic [MRM_CIR_W-1:0] value);
    return int'(signed'({{6{value[MRM_CIR_W-1]}}, value}));
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR [%s] cycle %0d: %s", frame.name, cycle, message);
  endfunction

  // Compare every lane of a row bus with the reference sums
  function automatic void check_row(string what, int row, logic [LANES*MRM_CIR_W-1:0] bus_i,
                                    logic [LANES*MRM_CIR_W-1:0] bus_q, const ref int want_i[WMAX],
                                    const ref int want_q[WMAX]);
    for (int k = 0; k < LANES; k++) begin
      int lag;
      int got_i;
      int got_q;
      lag   = row * LANES + k;
      got_i = sext26(bus_i[MRM_CIR_W*k+:MRM_CIR_W]);
      got_q = sext26(bus_q[MRM_CIR_W*k+:MRM_CIR_W]);
      checks++;
      if (got_i != want_i[lag] || got_q != want_q[lag]) begin
        fail($sformatf(
             "%s lag %0d got (%0d,%0d) expected (%0d,%0d)",
             what,
             lag,
             got_i,
             got_q,
             want_i[lag],
             want_q[lag]
             ));
      end
    end
  endfunction

  // Build positions, polarities and samples, then the direct-sum reference
  function automatic void build_frame();
    longint acc;
    longint rate;
    int total;
    int p;
    int seg;
    int n;
    total = frame.seg_len[0] + (frame.segments > 1 ? frame.seg_len[1] : 0);
    rate  = ONE + frame.drift;
    acc   = longint'(frame.offset) * ONE;
    for (p = 0; p < total; p++) begin
      seg = (p < frame.seg_len[0]) ? 0 : 1;
      if (p > 0) begin
        acc += (p < frame.burst ? frame.burst_spacing : frame.spacing) * rate;
        if (frame.jitter > 0) acc += longint'($urandom_range(frame.jitter)) * ONE;
        if (p == frame.seg_len[0]) acc += 2 * frame.gap * rate;
      end
      pulse_pos[p] = int'((acc + (ONE >> 1)) >>> 30);
      pulse_neg[p] = $urandom_range(1);
      pulse_seg[p] = seg;
    end
    pulse_count = total;
    slips = 0;
    for (p = 1; p < total; p++) begin
      if (p != frame.seg_len[0] && p >= frame.burst && pulse_pos[p] - pulse_pos[p-1] != frame.spacing)
        slips++;
    end
    span = pulse_pos[total-1] + frame.window;
    if (span % 2 == 1) span++;
    for (n = 0; n < span; n++) begin
      sample_i[n] = $urandom_range(4094) - 2047;
      sample_q[n] = $urandom_range(4094) - 2047;
    end
    for (int l = 0; l < WMAX; l++) begin
      expect_i[l] = 0;
      expect_q[l] = 0;
      seg1_i[l]   = 0;
      seg1_q[l]   = 0;
    end
    for (p = 0; p < total; p++) begin
      int sign;
      sign = pulse_neg[p] ? -1 : 1;
      for (int l = 0; l < frame.window; l++) begin
        if (!frame.place || pulse_seg[p] == 1) begin
          expect_i[l] += sign * sample_i[pulse_pos[p]+l];
          expect_q[l] += sign * sample_q[pulse_pos[p]+l];
        end
        if (pulse_seg[p] == 0) begin
          seg1_i[l] += sign * sample_i[pulse_pos[p]+l];
          seg1_q[l] += sign * sample_q[pulse_pos[p]+l];
        end
      end
    end
  endfunction

  // Tell whether a pulse carries SEG1_LAST
  function automatic bit writes_back(int p);
    return (frame.segments > 1) && (p == frame.seg_len[0] - 1 ||
        (frame.wb_every > 0 && p < frame.seg_len[0] && p % frame.wb_every == frame.wb_every - 1));
  endfunction

  // Give the n-th pulse that carries SEG1_LAST, or -1
  function automatic int writing_pulse(int n);
    int seen;
    seen = 0;
    for (int p = 0; p < frame.seg_len[0]; p++) begin
      if (writes_back(p)) begin
        if (seen == n) return p;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic logic [MRM_EV_W-1:0] make_event(int p);
    logic [MRM_EV_W-1:0] ev;
    bit restart;
    ev = '0;
    restart = (p == 0) || (frame.place && p == frame.seg_len[0]);
    ev[MRM_EV_PULSE_LSB+:MRM_EV_PULSE_W] = p[MRM_EV_PULSE_W-1:0];
    ev[MRM_EV_POS_LSB+:MRM_IDX_W] = pulse_pos[p][MRM_IDX_W-1:0];
    ev[MRM_EV_NEG_LSB] = pulse_neg[p];
    ev[MRM_EV_SEG_LSB+:2] = pulse_seg[p][1:0];
    ev[MRM_EV_CIR_LSB] = !frame.place || pulse_seg[p] == 1;
    ev[MRM_EV_CIR_FIRST_LSB] = restart;
    ev[MRM_EV_SEG1_LAST_LSB] = writes_back(p);
    ev[MRM_EV_LAST_LSB] = (p == pulse_count - 1);
    ev[MRM_EV_SEG_FIRST_LSB] = (p == 0) || (p == frame.seg_len[0]);
    return ev;
  endfunction

  // Drive events and samples
  always @(negedge clk) begin
    if (seq_end || !seq_arm) begin
      sch_c_valid <= 1'b0;
    end else if (sch_c_valid && !accepted) begin
      // Hold the offer until it is taken
    end else if (feeding) begin
      bit offer;
      offer = (event_ptr < pulse_count);
      if (offer && frame.hold_pct > 0 && pulse_pos[event_ptr] > sample_ptr + 64 && $urandom_range(
              99
          ) < frame.hold_pct) begin
        offer = 1'b0;
      end
      if (offer && frame.lead > 0 && pulse_pos[event_ptr] > sample_ptr + frame.lead) begin
        offer = 1'b0;
      end
      if (offer && event_ptr == frame.late_pulse && sample_ptr <= pulse_pos[event_ptr] + 2) begin
        offer = 1'b0;
      end
      sch_c_valid <= offer;
      sch_c_event <= offer ? make_event(event_ptr) : '0;
    end else begin
      sch_c_valid <= 1'b0;
    end
  end

  always @(negedge clk) begin
    if (feeding) begin
      if (sample_ptr < span && $urandom_range(99) >= frame.valid_gap_pct) begin
        mf_valid <= 1'b1;
        mf_sof   <= (sample_ptr == 0);
        mf_idx   <= sample_ptr[MRM_IDX_W-1:0];
        mf_i0    <= sample_i[sample_ptr][MRM_MF_W-1:0];
        mf_q0    <= sample_q[sample_ptr][MRM_MF_W-1:0];
        mf_i1    <= sample_i[sample_ptr+1][MRM_MF_W-1:0];
        mf_q1    <= sample_q[sample_ptr+1][MRM_MF_W-1:0];
      end else begin
        mf_valid <= 1'b0;
        mf_sof   <= 1'b0;
      end
    end else begin
      mf_valid <= 1'b0;
      mf_sof   <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (feeding) begin
      if (sch_c_valid && sch_c_ready) event_ptr <= event_ptr + 1;
    end
    accepted <= sch_c_valid && sch_c_ready;
    if (feeding) begin
      if (mf_valid) sample_ptr <= sample_ptr + 2;
    end
    if (rst_n && cor_overrun) overrun_seen <= 1'b1;
    if (rst_n && dut.task_valid_s4 && dut.u_lanes.use_forward_s4[0]) forward_hits <= forward_hits + 1;
  end

  // Check write-back rows against the reference of segment 1
  always @(posedge clk) begin
    if (rst_n && cor_wb_valid) begin
      int row;
      row = int'(cor_wb_row);
      if (!frame.place) fail("write-back without previous-segment placement");
      if (row >= frame.window / LANES) fail($sformatf("write-back of inactive row %0d", row));
      else if (frame.wb_every == 0) begin
        if (wb_seen[row]) fail($sformatf("row %0d written back twice", row));
        wb_seen[row] = 1'b1;
        check_row("write-back", row, cor_wb_i, cor_wb_q, seg1_i, seg1_q);
      end else if (!frame.expect_overrun) begin
        // The n-th write-back of a row holds the sum up to the n-th pulse
        // that writes back, because one row takes its pulses in order
        int n;
        int last;
        n = wb_rows_seen[row];
        last = writing_pulse(n);
        wb_rows_seen[row]++;
        for (int k = 0; k < LANES; k++) begin
          int lag;
          int got_i;
          int got_q;
          lag = row * LANES + k;
          partial_i[k] = 0;
          partial_q[k] = 0;
          for (int p = 0; p <= last; p++) begin
            partial_i[k] += (pulse_neg[p] ? -1 : 1) * sample_i[pulse_pos[p]+lag];
            partial_q[k] += (pulse_neg[p] ? -1 : 1) * sample_q[pulse_pos[p]+lag];
          end
          got_i = sext26(cor_wb_i[MRM_CIR_W*k+:MRM_CIR_W]);
          got_q = sext26(cor_wb_q[MRM_CIR_W*k+:MRM_CIR_W]);
          checks++;
          if (last < 0 || got_i != partial_i[k] || got_q != partial_q[k]) begin
            fail($sformatf(
                 "write-back %0d of row %0d lag %0d got (%0d,%0d) expected (%0d,%0d)",
                 n,
                 row,
                 lag,
                 got_i,
                 got_q,
                 partial_i[k],
                 partial_q[k]
                 ));
          end
        end
      end
    end
  end

  // Close the write-back port between jobs. The write-back flag is
  // registered from the stage 4 task, and the edge that samples seq_end
  // clears task valid in stages 2 to 4, so only the task already in stage 4
  // may write back, in the cycle after that edge. From the next edge until a
  // job starts on the rising edge of seq_arm no write-back is legal.
  always @(posedge clk) begin
    if (!rst_n) begin
      arm_q     <= 1'b0;
      end_q     <= 1'b0;
      wb_closed <= 1'b1;
      wb_count  <= 0;
    end else begin
      if (wb_closed && cor_wb_valid) begin
        fail($sformatf("write-back of row %0d after the job ended", cor_wb_row));
      end
      if (cor_wb_valid) wb_count <= wb_count + 1;
      arm_q <= seq_arm;
      end_q <= seq_end;
      if (seq_arm && !arm_q) wb_closed <= 1'b0;
      else if (end_q) wb_closed <= 1'b1;
    end
  end

  // Space write-back rows by the fp reader's row time, across job ends too
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_last_cycle <= -WB_GAP;
    end else if (cor_wb_valid) begin
      checks++;
      if (cycle - wb_last_cycle < WB_GAP) begin
        fail($sformatf(
             "write-back of row %0d %0d cycles after the one before, least %0d",
             cor_wb_row,
             cycle - wb_last_cycle,
             WB_GAP
             ));
      end
      if (cycle - wb_last_cycle < wb_gap_min) wb_gap_min = cycle - wb_last_cycle;
      wb_last_cycle <= cycle;
    end
  end

  task automatic clock(int count);
    repeat (count) @(negedge clk);
  endtask

  // Check every DMA lane answer against the reference sums
  always @(posedge clk) begin
    int lag;
    int due;
    if (!rst_n) begin
      lane_lags.delete();
      lane_due.delete();
    end else begin
      if (cor_lane_valid) begin
        if (lane_lags.size() == 0) begin
          fail("DMA lane answer with no read outstanding");
        end else begin
          lag = lane_lags.pop_front();
          due = lane_due.pop_front();
          checks++;
          lane_checks++;
          if (cycle != due) fail($sformatf("lag %0d answered %0d cycles late", lag, cycle - due));
          if (sext26(cor_lane_i) != expect_i[lag] || sext26(cor_lane_q) != expect_q[lag])
            fail($sformatf(
                 "DMA lane of lag %0d got (%0d,%0d) expected (%0d,%0d)",
                 lag,
                 sext26(cor_lane_i),
                 sext26(cor_lane_q),
                 expect_i[lag],
                 expect_q[lag]
                 ));
        end
      end
      if (lane_lags.size() != 0 && cycle > lane_due[0]) begin
        fail($sformatf("DMA lane of lag %0d not answered", lane_lags[0]));
        void'(lane_lags.pop_front());
        void'(lane_due.pop_front());
      end
      if (dma_rd_req) begin
        lane_lags.push_back(int'(dma_rd_row) * LANES + int'(dma_rd_lane));
        lane_due.push_back(cycle + LANE_LATENCY);
      end
    end
  end

  // Compare the row that fp reads
  task automatic check_fp_row(int row);
    checks++;
    if (!cor_rd_valid || cor_rd_tag) begin
      fail($sformatf("no fp answer for row %0d after %0d cycles", row, READ_LATENCY));
      return;
    end
    if (int'(cor_rd_row) != row) fail($sformatf("read row %0d answered %0d", row, cor_rd_row));
    check_row("fp read", row, cor_rd_i, cor_rd_q, expect_i, expect_q);
  endtask

  // Read one row, through fp whole or through the DMA a lane per cycle. With
  // adjacent set, an fp read of the next row follows the DMA's last lane in
  // the next cycle, because the two readers never ask in one cycle.
  task automatic read_row(int row, bit use_dma, bit adjacent);
    int next_row;
    next_row = (row + 1) % (frame.window / LANES);
    if (use_dma) begin
      for (int k = 0; k < LANES; k++) begin
        @(negedge clk);
        dma_rd_req  <= 1'b1;
        dma_rd_row  <= row[ROW_W-1:0];
        dma_rd_lane <= LANE_W'(k);
      end
      @(negedge clk);
      dma_rd_req <= 1'b0;
      if (adjacent) begin
        fp_rd_req <= 1'b1;
        fp_rd_row <= next_row[ROW_W-1:0];
        @(negedge clk);
        fp_rd_req <= 1'b0;
        clock(READ_LATENCY - 1);
        check_fp_row(next_row);
      end
      clock(LANE_LATENCY);
      checks++;
      if (lane_lags.size() != 0) fail($sformatf("%0d DMA lanes of row %0d unanswered", lane_lags.size(), row));
    end else begin
      @(negedge clk);
      fp_rd_req <= 1'b1;
      fp_rd_row <= row[ROW_W-1:0];
      @(negedge clk);
      fp_rd_req <= 1'b0;
      clock(READ_LATENCY - 1);
      check_fp_row(row);
    end
  endtask

  // Give the descriptor code of a spacing in samples, 3 where none fits
  function automatic logic [MRM_D_SPACING_W-1:0] spacing_code(int spacing);
    case (spacing)
      8: return MRM_SPACING_4;
      16: return MRM_SPACING_8;
      32: return MRM_SPACING_16;
      default: return 2'd3;
    endcase
  endfunction

  // Arm with the window and placement
  task automatic arm_frame();
    @(negedge clk);
    seq_desc = '0;
    seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W] = frame.window[MRM_D_WINDOW_W-1:0];
    seq_desc[MRM_D_PLACE_LSB] = frame.place;
    seq_desc[MRM_D_NSEG_LSB+:MRM_D_NSEG_W] = frame.segments[1:0] - 2'd1;
    seq_desc[MRM_D_SPACING_LSB+:MRM_D_SPACING_W] = spacing_code(frame.spacing);
    seq_desc[MRM_D_DRIFT_LSB+:MRM_D_DRIFT_W] = frame.drift[MRM_D_DRIFT_W-1:0];
    dut.corr_checker.overrun_expected = frame.expect_overrun;
    seq_arm = 1'b1;
    overrun_seen = 1'b0;
    forward_hits = 0;
    event_ptr = 0;
    sample_ptr = 0;
  endtask

  // Run one frame end to end
  task automatic run_frame();
    int timeout;
    int rows;
    int start_cycle;
    build_frame();
    rows = frame.window / LANES;
    for (int r = 0; r < ROWS; r++) begin
      wb_seen[r] = 1'b0;
      wb_rows_seen[r] = 0;
    end
    $display("frame %0d [%s]: W=%0d S=%0d pulses=%0d drift=%0d slips=%0d place=%0d span=%0d",
             frames_run, frame.name, frame.window, frame.spacing, pulse_count, frame.drift, slips,
             frame.place, span);

    arm_frame();
    wb_gap_min = MAX_SAMPLES;
    clock(2);
    checks++;
    if (cor_done) fail("done high after arm");
    feeding = 1'b1;
    start_cycle = cycle;

    // Feed until the span is written and done rises
    timeout = span + 20 * pulse_count + 200;
    while (!(cor_done && sample_ptr >= span) && timeout > 0 && !(frame.expect_overrun && overrun_seen)) begin
      @(negedge clk);
      timeout--;
    end
    feeding = 1'b0;
    clock(4);
    if (wb_gap_min < MAX_SAMPLES)
      $display("  write-back rows at least %0d cycles apart", wb_gap_min);

    checks++;
    if (frame.expect_overrun) begin
      if (!overrun_seen) fail("expected cor_overrun, none seen");
      else $display("  cor_overrun raised as expected");
    end else begin
      if (overrun_seen) fail("unexpected cor_overrun");
      if (!cor_done) fail("cor_done not raised");
      $display("  done after %0d cycles, %0d samples, %0d forwarded sums", cycle - start_cycle,
               span, forward_hits);
      if (frame.window == LANES && frame.spacing == 2) begin
        checks++;
        if (forward_hits == 0) fail("one-row frame forwarded no sum");
      end

      // Read every row, alternating requesters, with fp right after the DMA once
      for (int r = 0; r < rows; r++) begin
        read_row(r, r % 2 == 1, r == 1);
      end
      if (frame.place && frame.wb_every == 0) begin
        for (int r = 0; r < rows; r++) begin
          checks++;
          if (!wb_seen[r]) fail($sformatf("row %0d never written back", r));
        end
      end
      if (frame.place && frame.wb_every > 0) begin
        for (int r = 0; r < rows; r++) begin
          checks++;
          if (writing_pulse(wb_rows_seen[r]) >= 0 || writing_pulse(wb_rows_seen[r] - 1) < 0) begin
            fail($sformatf("row %0d written back %0d times", r, wb_rows_seen[r]));
          end
        end
      end
    end

    // End the job
    @(negedge clk);
    seq_end = 1'b1;
    @(negedge clk);
    seq_end = 1'b0;
    seq_arm = 1'b0;
    clock(3);
    frames_run++;
  endtask

  function automatic frame_t default_frame(string name, int window, int spacing, int pulses);
    frame_t f;
    f.name = name;
    f.window = window;
    f.spacing = spacing;
    f.seg_len[0] = pulses;
    f.seg_len[1] = 0;
    f.segments = 1;
    f.gap = 0;
    f.offset = 16 + $urandom_range(40);
    f.drift = 0;
    f.place = 1'b0;
    f.expect_overrun = 1'b0;
    f.late_pulse = -1;
    f.valid_gap_pct = 0;
    f.hold_pct = 0;
    f.burst = 0;
    f.burst_spacing = spacing;
    f.wb_every = 0;
    f.jitter = 0;
    f.lead = 0;
    return f;
  endfunction

  // Two segments at full window with previous-segment placement
  function automatic frame_t placed_frame(string name, int pulses);
    frame_t f;
    f = default_frame(name, WMAX, WMAX / LANES * 2, pulses);
    f.place = 1'b1;
    f.segments = 2;
    f.seg_len[0] = pulses / 2;
    f.seg_len[1] = pulses - pulses / 2;
    f.gap = 3;
    return f;
  endfunction

  // Segment 1 opens with a burst of pulses two samples apart, above one task
  // per cycle, and ends with its last pulse at the full-load spacing. The
  // burst's backlog delays the last pulse's lower write-back rows, while its
  // upper rows are ready on time, so without the hold two write-back rows
  // would come closer than the fp reader's row time.
  function automatic frame_t burst_frame(string name, int burst, int burst_spacing, int tail);
    frame_t f;
    f = default_frame(name, WMAX, WMAX / LANES * 2, burst + tail);
    f.place = 1'b1;
    f.segments = 2;
    f.seg_len[0] = burst + tail;
    f.seg_len[1] = 4;
    f.gap = WMAX;
    f.burst = burst;
    f.burst_spacing = burst_spacing;
    return f;
  endfunction

  function automatic int random_drift();
    return $urandom_range(2 * MRM_DRIFT_MAX) - MRM_DRIFT_MAX;
  endfunction

  // Random window and spacing within the load limit
  function automatic frame_t random_frame(string name, int pulses);
    frame_t f;
    int rows;
    int spacing;
    rows = 1 + $urandom_range(ROWS - 1);
    spacing = 2 * rows + 2 * $urandom_range(3);
    f = default_frame(name, rows * LANES, spacing, pulses);
    f.drift = ($urandom_range(1) == 0) ? (($urandom_range(1) ? 1 : -1) * MRM_DRIFT_MAX * 200) :
        random_drift();
    f.valid_gap_pct = $urandom_range(1) ? 0 : 10;
    f.hold_pct = $urandom_range(1) ? 0 : 30;
    if (ROWS >= 2 && $urandom_range(2) == 0) begin
      f.place = 1'b1;
      f.segments = 2;
      f.seg_len[0] = pulses / 2;
      f.seg_len[1] = pulses - pulses / 2;
      f.gap = $urandom_range(3) * spacing;
    end
    return f;
  endfunction

  initial begin
    string scenario;
    int sweeps;
    int pulses;
    int seed;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "sweep";
    if (!$value$plusargs("frames=%d", sweeps)) sweeps = 20;
    if (!$value$plusargs("pulses=%d", pulses)) pulses = 64;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    feeding = 1'b0;
    #0.5 rst_n = 1'b0;
    $display("mrm_corr_tb: LANES=%0d WMAX=%0d SWIN=%0d OPEN=%0d scenario=%s seed=%0d", LANES, WMAX,
             SWIN, OPEN, scenario, seed);

    clock(3);
    rst_n = 1'b1;
    clock(3);

    if (scenario == "sweep") begin
      // Back-to-back tasks on one row
      frame = default_frame("one-row back-to-back", LANES, 2, pulses);
      run_frame();
      // Full load, one task per cycle
      frame = default_frame("full load", WMAX, WMAX / LANES * 2, pulses);
      frame.drift = -MRM_DRIFT_MAX * 40;
      run_frame();
      // Previous-segment placement
      frame = placed_frame("restart", pulses);
      run_frame();
      // Late event
      frame = default_frame("late event", WMAX, WMAX / LANES * 2, pulses);
      frame.late_pulse = pulses / 2;
      frame.expect_overrun = 1'b1;
      run_frame();
      // Load above one task per cycle
      frame = default_frame("forced overrun", WMAX, 2, pulses);
      frame.expect_overrun = 1'b1;
      run_frame();
      for (int f = 0; f < sweeps; f++) begin
        frame = random_frame($sformatf("random %0d", f), pulses);
        run_frame();
      end
    end else if (scenario == "reset") begin
      // Reset in mid-frame, then a clean frame
      frame = default_frame("reset victim", WMAX, WMAX / LANES * 2, pulses);
      build_frame();
      @(negedge clk);
      seq_desc = '0;
      seq_desc[MRM_D_WINDOW_LSB+:MRM_D_WINDOW_W] = frame.window[MRM_D_WINDOW_W-1:0];
      seq_arm = 1'b1;
      event_ptr = 0;
      sample_ptr = 0;
      clock(2);
      feeding = 1'b1;
      clock(span / 4);
      rst_n   = 1'b0;
      feeding = 1'b0;
      seq_arm = 1'b0;
      clock(2);
      checks++;
      if (sch_c_ready || cor_done || cor_rd_valid || cor_lane_valid || cor_wb_valid)
        fail("outputs open in reset");
      rst_n = 1'b1;
      $display("reset in mid-frame released");
      frame = default_frame("after reset", WMAX, WMAX / LANES * 2, pulses);
      frame.drift = random_drift();
      run_frame();
      // End a job in mid-frame, then a clean frame
      frame = default_frame("ended early", WMAX, WMAX / LANES * 2, pulses);
      build_frame();
      @(negedge clk);
      seq_arm = 1'b1;
      event_ptr = 0;
      sample_ptr = 0;
      clock(2);
      feeding = 1'b1;
      clock(span / 4);

      // End the job in a cycle that takes a negative event. The offer is read
      // half a cycle after the driver's edge, once it has settled.
      begin
        int wait_cycles;
        wait_cycles = 0;
        #0.5;
        while (!(sch_c_valid && sch_c_ready && sch_c_event[MRM_EV_NEG_LSB]) && wait_cycles < span) begin
          @(negedge clk);
          #0.5;
          wait_cycles++;
        end
        checks++;
        if (wait_cycles == span) fail("no negative event taken before the early end");
      end
      feeding = 1'b0;
      seq_end = 1'b1;
      $display("  ended early in a cycle that takes a negative event");
      @(negedge clk);
      seq_end = 1'b0;
      seq_arm = 1'b0;
      clock(3);
      frame = default_frame("after end", WMAX, WMAX / LANES * 2, pulses);
      run_frame();

      // End a placed job while segment 1's last pulse still has row tasks in
      // flight, so the rows it has not yet reached must never be written back
      frame = placed_frame("ended in write-back", pulses);
      build_frame();
      for (int r = 0; r < ROWS; r++) wb_seen[r] = 1'b0;
      $display("frame [%s]: W=%0d S=%0d pulses=%0d place=1 span=%0d", frame.name, frame.window,
               frame.spacing, pulse_count, span);
      arm_frame();
      clock(2);
      feeding = 1'b1;

      // Wait for the second row task of the last pulse in stage 2
      begin
        int seg1_tasks;
        int end_after;
        int timeout;
        int written;
        seg1_tasks = 0;
        end_after = (ROWS > 1) ? 2 : 1;
        timeout = span + 20 * pulse_count + 200;
        while (seg1_tasks < end_after && timeout > 0) begin
          @(negedge clk);
          if (dut.task_valid_s2 && dut.task_info_s2[dut.u_issue.INFO_SEG1_LAST]) seg1_tasks++;
          timeout--;
        end
        checks++;
        if (seg1_tasks < end_after) fail("last pulse of segment 1 never issued its row tasks");

        // End the job with that task in stage 2
        feeding = 1'b0;
        seq_end = 1'b1;
        written = wb_count;
        @(negedge clk);
        seq_end = 1'b0;
        seq_arm = 1'b0;
        clock(8);
        $display("  ended with %0d of %0d rows written back, %0d later", written, ROWS,
                 wb_count - written);
        checks++;
        if (ROWS > 1 && written == 0) fail("no row written back before the end");
      end
      frame = placed_frame("placed after end", pulses);
      run_frame();
    end else if (scenario == "wb_space") begin
      int burst;
      int burst_spacing;
      int tail;
      if (!$value$plusargs("burst=%d", burst)) burst = 64;
      if (!$value$plusargs("burst_spacing=%d", burst_spacing)) burst_spacing = 2;
      if (!$value$plusargs("tail=%d", tail)) tail = 8;
      if (WB_GAP < 2) fail($sformatf("write-back spacing of %0d cycles cannot be held", WB_GAP));

      // Rows held apart, all correct and no overrun
      frame = burst_frame("write-back burst", burst, burst_spacing, tail);
      run_frame();
      checks++;
      if (dut.corr_checker.wb_held_cycles_q == 0) fail("the burst never met the write-back hold");
      else $display("  write-back hold met %0d cycles", dut.corr_checker.wb_held_cycles_q);

      // The held row is the oldest ready task, so it must issue as soon as
      // the spacing has passed
      checks++;
      if (wb_gap_min != WB_GAP) begin
        fail($sformatf("closest write-back rows %0d cycles apart, expected exactly %0d", wb_gap_min,
                       WB_GAP));
      end

      // Every pulse of segment 1 writes back, so the held rows fall behind
      // the writer until the window overruns
      frame = placed_frame("write-back flood", pulses);
      frame.wb_every = 1;
      frame.expect_overrun = 1'b1;
      run_frame();

      // A clean placed frame afterwards
      frame = placed_frame("placed after flood", pulses);
      run_frame();

      // Every segment 1 pulse writes back at a load the hold can keep up
      // with. Pulses come one to two rows apart and each event only just
      // ahead of its samples, so rows wait on the event bus and the
      // write-back flag is taken from it.
      for (int lead = 4; lead <= LANES; lead = lead * 4) begin
        frame = placed_frame($sformatf("write-back every pulse, lead %0d", lead), pulses);
        frame.window = 2 * LANES;
        frame.spacing = LANES;
        frame.jitter = LANES;
        frame.lead = lead;
        frame.wb_every = 1;
        run_frame();
      end

      // Every fourth pulse writes back, so younger rows with ordinary tasks
      // issue while an older write-back row is held
      frame = placed_frame("write-back every fourth pulse", pulses);
      frame.window = (ROWS < 4 ? ROWS : 4) * LANES;
      frame.spacing = LANES / 2;
      frame.jitter = LANES / 8;
      frame.wb_every = 4;
      run_frame();
      checks++;
      if (dut.corr_checker.wb_passed_cycles_q == 0) begin
        fail("no row issued past an older held write-back row");
      end else begin
        $display("  write-back hold met %0d cycles, passed by a younger row in %0d",
                 dut.corr_checker.wb_held_cycles_q, dut.corr_checker.wb_passed_cycles_q);
      end

      // Two segments without placement write nothing back
      frame = placed_frame("two segments unplaced", pulses);
      frame.place = 1'b0;
      run_frame();
    end else if (scenario == "full") begin
      // Window of 1024 lags at 8 chips
      frame = default_frame("W=1024 S=16", 1024, 16, pulses);
      frame.drift = -MRM_DRIFT_MAX * 40;
      run_frame();
      frame = default_frame("W=512 S=8", 512, 8, pulses);
      frame.drift = MRM_DRIFT_MAX * 40;
      frame.place = 1'b1;
      frame.segments = 2;
      frame.seg_len[0] = pulses / 4;
      frame.seg_len[1] = pulses / 4;
      frame.gap = 8;
      run_frame();
      frame = default_frame("one-row back-to-back", LANES, 2, pulses / 4);
      run_frame();
      frame = default_frame("late event", 512, 8, pulses / 4);
      frame.late_pulse = 10;
      frame.expect_overrun = 1'b1;
      run_frame();
      frame = default_frame("forced overrun", 1024, 4, pulses);
      frame.expect_overrun = 1'b1;
      run_frame();
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end

    if (frames_run > 0 && lane_checks == 0) fail("no DMA lane read was checked");
    $display("mrm_corr_tb: %0d frames, %0d checks, %0d DMA lanes, %0d errors", frames_run, checks,
             lane_checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
