// Sequencer testbench

`timescale 1ns / 1ps

module mrm_seq_tb;

  parameter int VERIFY = 0;

  // Status codes and reason bits of the record format
  localparam logic [7:0] StOk = 8'd0;
  localparam logic [7:0] StInvalid = 8'd1;
  localparam logic [7:0] StKey = 8'd2;
  localparam logic [7:0] StZeroized = 8'd3;
  localparam logic [7:0] StSampleGap = 8'd4;
  localparam logic [7:0] StOverrun = 8'd5;
  localparam logic [7:0] StNoPath = 8'd6;
  localparam logic [7:0] StAborted = 8'd7;

  typedef enum int {
    SC_OK,
    SC_NO_PATH,
    SC_GAP,
    SC_COR_OVERRUN,
    SC_CHK_OVERRUN,
    SC_ZEROIZE_ARMED,
    SC_ZEROIZE_RUN,
    SC_ABORT_ARMED,
    SC_ABORT_RUN,
    SC_ABORT_AT_END,
    SC_ABORT_OFFERED,
    SC_ABORT_LATE,
    SC_ABORT_AT_BIND,
    SC_ABORT_BEFORE_BIND,
    SC_ZEROIZE_AT_BIND,
    SC_ZEROIZE_BEFORE_BIND,
    SC_ABORT_SAT,
    SC_ZEROIZE_SAT,
    SC_COUNT
  } scenario_t;

  class Job;
    int                 index;
    logic      [1023:0] desc;
    bit                 invalid;
    bit                 key_ok;
    scenario_t          scenario;
    logic      [   3:0] mf_gen;
    logic      [   3:0] fp_gen;
    int                 strobes_planned;
    int                 late_delay;

    // What happened to it
    bit                 aborted;
    bit                 bound;
    logic      [  47:0] frame_ts;
    int                 strobes;
    logic      [  15:0] sat;
    logic      [  21:0] fp_q10;
    logic      [  10:0] peak;
    logic      [  31:0] floor_value;
    logic      [  31:0] thr;
    logic      [  15:0] resid;
    logic      [   5:0] reason;
    logic      [   2:0] span_reason;
    logic      [   4:0] span_beats;
    logic      [  15:0] n;
    logic      [  31:0] e_fp;
    logic      [  31:0] early;
    logic      [   6:0] agree;
    logic      [   6:0] disp;
    logic      [  15:0] cnt;
    logic      [  25:0] t_i;
    logic      [  25:0] t_q;
  endclass

  logic          clk;
  logic          rst_n;
  logic [1023:0] reg_desc;
  logic          reg_push;
  logic          reg_abort;
  logic [   2:0] queue_count;
  logic [  15:0] next_seq;
  logic          armed;
  logic          running;
  logic          slot_busy;
  logic [   2:0] slot;
  logic          cnt_frames;
  logic          cnt_ignored;
  logic          cnt_in_job;
  logic          cnt_missed;
  logic          irq_verdict;
  logic          irq_missed;
  logic [1023:0] seq_desc;
  logic          seq_arm;
  logic          seq_bound;
  logic          seq_end;
  logic [   3:0] seq_mf_gen;
  logic [   3:0] seq_fp_gen;
  logic [   3:0] mf_gen_committed;
  logic          mf_building;
  logic [   3:0] fp_gen_committed;
  logic          fp_building;
  logic          key_req;
  logic          key_ack;
  logic          key_ok;
  logic          zeroize_job;
  logic          ing_edge;
  logic          ing_bind;
  logic [  47:0] ing_frame_ts;
  logic          ing_gap;
  logic [  15:0] ing_sat_count;
  logic          cor_overrun;
  logic          fp_done;
  logic          fp_no_path;
  logic [  21:0] fp_q10;
  logic [  10:0] fp_peak_lag;
  logic [  31:0] fp_floor;
  logic [  31:0] fp_thr;
  logic          fp_busy;
  logic          chk_done;
  logic          chk_overrun;
  logic [   5:0] chk_reason;
  logic [   2:0] chk_span_reason;
  logic [   4:0] chk_span_beats;
  logic [ 127:0] mf_taps;
  logic [  15:0] chk_n;
  logic [  31:0] chk_e_fp;
  logic [  31:0] chk_early;
  logic [   6:0] chk_agree;
  logic [   6:0] chk_disp;
  logic [  15:0] chk_cnt;
  logic [  25:0] chk_t_i;
  logic [  25:0] chk_t_q;
  logic          resid_valid;
  logic [  15:0] resid_q10;
  logic          rec_valid;
  logic          rec_ready;
  logic [ 511:0] rec_data;
  logic          rec_snap;
  logic          rec_met;
  logic [   4:0] rec_met_beats;
  logic [  10:0] rec_window;
  logic [  63:0] rec_snap_addr;
  logic [  63:0] rec_met_addr;
  logic          src_busy;
  logic          ring_free;

  mrm_seq #(
      .VERIFY(VERIFY)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_desc         (reg_desc),
      .reg_push         (reg_push),
      .reg_abort        (reg_abort),
      .seq_queue_count  (queue_count),
      .seq_next_seq     (next_seq),
      .seq_armed        (armed),
      .seq_running      (running),
      .seq_slot_busy    (slot_busy),
      .seq_slot         (slot),
      .seq_cnt_frames   (cnt_frames),
      .seq_cnt_ignored  (cnt_ignored),
      .seq_cnt_in_job   (cnt_in_job),
      .seq_cnt_missed   (cnt_missed),
      .seq_irq_verdict  (irq_verdict),
      .seq_irq_missed   (irq_missed),
      .seq_desc         (seq_desc),
      .seq_arm          (seq_arm),
      .seq_bound        (seq_bound),
      .seq_end          (seq_end),
      .seq_mf_gen       (seq_mf_gen),
      .seq_fp_gen       (seq_fp_gen),
      .mf_gen_committed (mf_gen_committed),
      .mf_building      (mf_building),
      .fp_gen_committed (fp_gen_committed),
      .fp_building      (fp_building),
      .mf_taps          (mf_taps),
      .seq_key_req      (key_req),
      .sts_key_ack      (key_ack),
      .sts_key_ok       (key_ok),
      .sts_zeroize_job  (zeroize_job),
      .ing_edge         (ing_edge),
      .ing_bind         (ing_bind),
      .ing_frame_ts     (ing_frame_ts),
      .ing_gap          (ing_gap),
      .ing_sat_count    (ing_sat_count),
      .cor_overrun      (cor_overrun),
      .fp_done          (fp_done),
      .fp_no_path       (fp_no_path),
      .fp_q10           (fp_q10),
      .fp_peak_lag      (fp_peak_lag),
      .fp_floor         (fp_floor),
      .fp_thr           (fp_thr),
      .fp_busy          (fp_busy),
      .chk_done         (chk_done),
      .chk_overrun      (chk_overrun),
      .chk_reason       (chk_reason),
      .chk_span_reason  (chk_span_reason),
      .chk_span_beats   (chk_span_beats),
      .chk_n            (chk_n),
      .chk_e_fp         (chk_e_fp),
      .chk_early        (chk_early),
      .chk_agree        (chk_agree),
      .chk_disp         (chk_disp),
      .chk_cnt          (chk_cnt),
      .chk_t_i          (chk_t_i),
      .chk_t_q          (chk_t_q),
      .sch_resid_valid  (resid_valid),
      .sch_resid_q10    (resid_q10),
      .seq_rec_valid    (rec_valid),
      .dma_rec_ready    (rec_ready),
      .seq_rec_data     (rec_data),
      .seq_rec_snap     (rec_snap),
      .seq_rec_met      (rec_met),
      .seq_rec_met_beats(rec_met_beats),
      .seq_rec_window   (rec_window),
      .seq_rec_snap_addr(rec_snap_addr),
      .seq_rec_met_addr (rec_met_addr),
      .dma_src_busy     (src_busy),
      .dma_ring_free    (ring_free)
  );

  // Testbench state
  Job            jobs           [int];
  Job            pending        [       $];
  int            pushed;
  int            lost_in_reset;
  int            records;
  int            errors;
  int            checks;
  longint        cycle;
  logic   [31:0] rng;
  int            ready_percent;
  bit            dma_hold;
  int            src_busy_left;
  bit            key_slot_bad   [       8];
  logic          strobe_req;
  bit            stub_bound;
  int            key_wait;
  bit            key_end_seen;
  Job            key_job;
  int            exp_frames;
  int            exp_ignored;
  int            exp_in_job;
  int            exp_missed;
  int            got_frames;
  int            got_ignored;
  int            got_in_job;
  int            got_missed;
  int            got_irq_missed;
  int            got_verdicts;
  int            scenario_seen  [SC_COUNT];
  logic   [15:0] expect_seq;
  logic          arm_before;
  bit            main_strobe;
  bit            main_abort;
  bit            dp_strobe;
  bit            dp_abort;
  logic   [15:0] sat_fixed;
  logic   [15:0] sat_stub;
  bit            sat_live;
  bit            sat_restart;
  bit            sat_adding;

  assign strobe_req = main_strobe || dp_strobe;
  assign reg_abort  = main_abort || dp_abort;
  assign ing_sat_count = sat_live ? sat_stub : sat_fixed;

  function automatic logic [31:0] random32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(random32() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(random32() % 100) < percent;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Descriptor fields, placed by word and bit as the specification lists them
  function automatic void put(ref logic [1023:0] desc, input int word, input int lsb,
                              input int width, input longint value);
    for (int b = 0; b < width; b++) desc[32*word+lsb+b] = value[b];
  endfunction

  function automatic longint field(logic [1023:0] desc, int word, int lsb, int width);
    longint value = 0;
    for (int b = 0; b < width; b++) value[b] = desc[32*word+lsb+b];
    return value;
  endfunction

  // Validation rules, computed independently of the design
  function automatic bit rules_broken(logic [1023:0] desc);
    int     spacing = int'(field(desc, 0, 0, 2));
    int     segments = int'(field(desc, 0, 2, 2)) + 1;
    bit     place = desc[7];
    bit     snap_en = desc[8];
    bit     met_en = desc[9];
    bit     dc_en = desc[10];
    int     dc_log2 = int'(field(desc, 0, 12, 4));
    int     window = int'(field(desc, 1, 0, 11));
    int     sts_offset = int'(field(desc, 1, 16, 16));
    longint drift = longint'($signed(desc[32*6+:32]));
    int     place_lag = int'(field(desc, 17, 0, 11));
    int     pre_offset = int'(field(desc, 17, 16, 6));
    int     early_span = int'(field(desc, 17, 24, 6));
    int     chips;
    int     length;
    if (spacing == 3) return 1;
    chips = 4 << spacing;
    for (int s = 0; s < segments; s++) begin
      length = int'(field(desc, 2 + s / 2, 16 * (s % 2), 13));
      if (length < 64 || length > 4096) return 1;
    end
    if (window % 128 != 0 || window < 256 || window > 1024 || window > 128 * chips) return 1;
    if (drift < -42950 || drift > 42950) return 1;
    if (dc_en && (dc_log2 < 4 || dc_log2 > 10)) return 1;
    if (dc_en && sts_offset < (1 << dc_log2) + 16) return 1;
    if (!dc_en && sts_offset < 16) return 1;
    if (field(desc, 0, 16, 4) > 12 || field(desc, 0, 20, 4) > 10) return 1;
    if (field(desc, 0, 24, 4) < 3 || field(desc, 0, 24, 4) > 8) return 1;
    if (early_span > pre_offset) return 1;
    if (!place && (place_lag < pre_offset || place_lag - pre_offset + 64 > window)) return 1;
    if (place && (segments == 1 || VERIFY != 0)) return 1;
    if (VERIFY != 0 && !desc[11]) return 1;
    if (snap_en && desc[32*22+:3] != 3'd0) return 1;
    if (met_en && desc[32*24+:3] != 3'd0) return 1;
    return 0;
  endfunction

  // A valid descriptor, then optionally one field pushed out of range
  function automatic logic [1023:0] make_desc(int index, bit break_one);
    logic [1023:0] desc = '0;
    int spacing = random_range(0, 2);
    int chips = 4 << spacing;
    int segments = random_range(1, 4);
    int window_max = (128 * chips > 1024) ? 1024 : 128 * chips;
    int window = 128 * random_range(2, window_max / 128);
    int dc_log2 = random_range(4, 10);
    bit dc_en = chance(50);
    int offset_min = dc_en ? (1 << dc_log2) + 16 : 16;
    int pre_offset = random_range(0, 63);
    int place_lag = random_range(pre_offset, window - 64 + pre_offset);
    for (int w = 0; w < 32; w++) desc[32*w+:32] = random32();
    put(desc, 0, 0, 2, spacing);
    put(desc, 0, 2, 2, segments - 1);
    put(desc, 0, 7, 1, (segments > 1 && VERIFY == 0) ? chance(50) : 0);
    put(desc, 0, 10, 1, dc_en);
    if (VERIFY != 0) put(desc, 0, 11, 1, 1);
    put(desc, 0, 12, 4, dc_log2);
    put(desc, 0, 16, 4, random_range(0, 12));
    put(desc, 0, 20, 4, random_range(0, 10));
    put(desc, 0, 24, 4, random_range(3, 8));
    put(desc, 1, 0, 11, window);
    put(desc, 1, 16, 16, random_range(offset_min, 65535));
    for (int s = 0; s < 4; s++) put(desc, 2 + s / 2, 16 * (s % 2), 13, random_range(64, 4096));
    put(desc, 6, 0, 32, random_range(-42950, 42950));
    put(desc, 5, 16, 16, index);
    put(desc, 17, 0, 11, place_lag);
    put(desc, 17, 16, 6, pre_offset);
    put(desc, 17, 24, 6, random_range(0, pre_offset));
    put(desc, 22, 0, 3, 0);
    put(desc, 24, 0, 3, 0);
    // Leave the span check off, so that its random fields are ignored
    put(desc, 30, 0, 1, 0);
    if (!break_one) return desc;
    case (random_range(
        0, 17
    ))
      0:  put(desc, 0, 0, 2, 3);
      1:  put(desc, 2, 0, 13, chance(50) ? 63 : 4097);
      2:  put(desc, 1, 0, 11, window + 64);
      3:  put(desc, 1, 0, 11, chance(50) ? 128 : 1152);
      4:  put(desc, 6, 0, 32, chance(50) ? 42951 : -42951);
      5:  put(desc, 6, 0, 32, chance(50) ? 42950 : -42950);
      6: begin
        put(desc, 0, 10, 1, 1);
        put(desc, 0, 12, 4, chance(50) ? 3 : 11);
      end
      7: begin
        put(desc, 0, 10, 1, 1);
        put(desc, 1, 16, 16, (1 << dc_log2) + 15 + random_range(0, 1));
      end
      8: begin
        put(desc, 0, 10, 1, 0);
        put(desc, 1, 16, 16, random_range(14, 17));
      end
      9:  put(desc, 0, 16, 4, random_range(12, 15));
      10: put(desc, 0, 20, 4, random_range(10, 15));
      11: put(desc, 0, 24, 4, chance(50) ? random_range(0, 3) : random_range(8, 15));
      12: put(desc, 17, 24, 6, random_range(pre_offset, 63));
      13: begin
        put(desc, 0, 7, 1, 0);
        put(desc, 17, 0, 11, chance(50) ? pre_offset - 1 : window - 64 + pre_offset + 1);
      end
      14: begin
        put(desc, 0, 7, 1, 1);
        put(desc, 0, 2, 2, 0);
      end
      15: begin
        put(desc, 0, 8, 1, 1);
        put(desc, 22, 0, 3, random_range(0, 7));
      end
      16: begin
        put(desc, 0, 9, 1, 1);
        put(desc, 24, 0, 3, random_range(0, 7));
      end
      default: begin
        if (VERIFY != 0 && chance(50)) begin
          put(desc, 0, 11, 1, 0);
        end else begin
          put(desc, 0, 2, 2, 0);
          put(desc, 0, 7, 1, 0);
          put(desc, 3, 0, 13, random_range(0, 8191));
          put(desc, 1, 0, 11, (spacing == 0) ? 640 : 1024);
        end
      end
    endcase
    return desc;
  endfunction

  // Expected record, built from the job's plan and the stub values
  // Round 1/1024 to 1/64, halves up
  function automatic longint round_q6(longint value);
    longint quotient;
    quotient = (value + 8) / 16;
    if ((value + 8) % 16 != 0 && value + 8 < 0) quotient--;
    return quotient;
  endfunction

  function automatic logic [511:0] expected_record(Job job, logic [15:0] seq);
    logic [511:0] rec = '0;
    logic [7:0] status;
    logic [9:0] reason;
    logic [63:0] ts;
    bit fp_fields;
    if (job.aborted) status = StAborted;
    else if (job.invalid) status = StInvalid;
    else if (!job.key_ok) status = StKey;
    else begin
      case (job.scenario)
        SC_NO_PATH: status = (VERIFY != 0) ? StOk : StNoPath;
        SC_GAP: status = StSampleGap;
        SC_COR_OVERRUN, SC_CHK_OVERRUN: status = StOverrun;
        SC_ZEROIZE_ARMED, SC_ZEROIZE_RUN, SC_ZEROIZE_AT_BIND, SC_ZEROIZE_BEFORE_BIND,
        SC_ZEROIZE_SAT:
        status = StZeroized;
        default: status = StOk;
      endcase
    end
    reason = 10'd0;
    if (status == StOk) reason = {job.span_reason, 1'b0, job.reason};
    if (status == StNoPath) reason[6] = 1'b1;
    rec[15:0] = seq;
    rec[23:16] = status;
    rec[24] = (status == StOk) && (reason == 0);
    rec[41:32] = reason;
    rec[63:48] = job.desc[32*5+16+:16];
    if (job.bound) begin
      rec[64+:48]  = job.frame_ts;
      rec[112+:16] = 16'(job.strobes);
      rec[432+:16] = job.sat;
    end
    fp_fields = (VERIFY == 0) && (status == StOk);
    if (fp_fields) begin
      ts = ({16'd0, job.frame_ts} + 64'(job.desc[32*1+16+:16])) * 64;
      ts = ts + 64'(round_q6(longint'(signed'(job.fp_q10)) - longint'(signed'(job.resid))));
      rec[128+:64] = ts;
      rec[192+:32] = 32'(round_q6(longint'(signed'(job.fp_q10))));
    end
    if (status == StOk || status == StNoPath) begin
      rec[224+:16] = 16'(round_q6(longint'(signed'(job.resid))));
      if (VERIFY == 0) begin
        rec[240+:16] = {5'd0, job.peak};
        rec[256+:32] = job.floor_value;
        rec[288+:32] = job.thr;
      end
    end
    if (status == StOk) begin
      rec[320+:32] = job.e_fp;
      rec[352+:32] = job.early;
      rec[384+:16] = job.n;
      rec[400+:7]  = job.agree;
      rec[408+:7]  = job.disp;
      rec[416+:16] = job.cnt;
      rec[448+:32] = 32'(signed'(job.t_i));
      rec[480+:32] = 32'(signed'(job.t_q));
    end
    return rec;
  endfunction

  // Record sink and abort bookkeeping, sampled at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (reg_abort) begin
        foreach (pending[k]) begin
          if (!(k == 0 && rec_valid)) pending[k].aborted = 1'b1;
        end
      end
      if (rec_valid && rec_ready) begin
        Job job;
        logic [511:0] want;
        records++;
        checks++;
        if (pending.size() == 0) begin
          fail("record with no job pending");
        end else begin
          job  = pending.pop_front();
          want = expected_record(job, expect_seq);
          if (rec_data !== want) begin
            for (int beat = 0; beat < 8; beat++) begin
              if (rec_data[64*beat+:64] !== want[64*beat+:64]) begin
                fail($sformatf(
                     "job %0d (scenario %0d) beat %0d: got %016h expected %016h",
                     job.index,
                     job.scenario,
                     beat,
                     rec_data[64*beat+:64],
                     want[64*beat+:64]
                     ));
              end
            end
          end
          begin
            bit blocks;
            blocks = (want[23:16] == StOk) || (want[23:16] == StNoPath);
            if (rec_snap !== (blocks && job.desc[8] && VERIFY == 0) ||
                rec_met !== (blocks && job.desc[9]) || rec_window !== job.desc[32+:11] ||
                rec_snap_addr !== job.desc[32*22+:64] || rec_met_addr !== job.desc[32*24+:64]) begin
              fail($sformatf("job %0d: block request fields wrong", job.index));
            end
            if (rec_met_beats !== ((want[23:16] == StOk) ? job.span_beats : 5'd0)) begin
              fail($sformatf("job %0d: %0d span metrics beats, expected %0d", job.index,
                             rec_met_beats, (want[23:16] == StOk) ? job.span_beats : 5'd0));
            end
          end
          if ((rec_snap || rec_met)) src_busy_left = random_range(3, 40);
        end
        expect_seq++;
      end
      if (cnt_frames) got_frames++;
      if (cnt_ignored) got_ignored++;
      if (cnt_in_job) got_in_job++;
      if (cnt_missed) got_missed++;
      if (irq_missed) got_irq_missed++;
      if (irq_verdict) got_verdicts++;

      // Admission rules
      if (seq_arm && !arm_before) begin
        checks++;
        if (fp_busy || src_busy) fail("job armed while the CIR or metrics were still in use");
        if (mf_building && seq_mf_gen == mf_gen_committed) fail("job armed on an unbuilt MF table");
        if (fp_building && seq_fp_gen == fp_gen_committed) fail("job armed on an unbuilt fp table");
        if (jobs.exists(int'(seq_desc[32*5+16+:16]))) begin
          Job job;
          job = jobs[int'(seq_desc[32*5+16+:16])];
          if (seq_mf_gen !== job.mf_gen || seq_fp_gen !== job.fp_gen) begin
            fail($sformatf(
                 "job %0d runs on generations %0d/%0d, pushed with %0d/%0d",
                 job.index,
                 seq_mf_gen,
                 seq_fp_gen,
                 job.mf_gen,
                 job.fp_gen
                 ));
          end
        end
      end
    end
  end

  always @(posedge clk) arm_before <= seq_arm;

  // Ring and table holds that release themselves
  int ring_hold;
  int src_hold;
  int build_hold;
  always @(negedge clk) begin
    if (ring_hold > 0) ring_hold--;
    if (build_hold > 0) build_hold--;
    ring_free <= (ring_hold == 0);
    if (build_hold == 0) mf_building <= 1'b0;
  end

  // DMA stub
  always @(negedge clk) begin
    rec_ready <= !dma_hold && chance(ready_percent);
    if (src_busy_left > 0) src_busy_left--;
    if (src_hold > 0) src_hold--;
    src_busy <= (src_busy_left > 0) || (src_hold > 0);
  end

  // Ingress stub, one register stage like the real edge logic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_edge     <= 1'b0;
      ing_bind     <= 1'b0;
      stub_bound   <= 1'b0;
      ing_frame_ts <= '0;
    end else begin
      ing_edge <= strobe_req;
      ing_bind <= strobe_req && seq_arm && !stub_bound && !seq_end;
      if (strobe_req && seq_arm && !stub_bound && !seq_end) begin
        stub_bound   <= 1'b1;
        ing_frame_ts <= corner_ts();
      end else if (seq_end) begin
        stub_bound <= 1'b0;
      end
    end
  end

  // Saturation count stub: it counts a saturated pair every cycle from its
  // restart and adds nothing from the seq_end cycle on, as the ingress does,
  // so its final value is what CNT_SAT received for the job
  always @(posedge clk) begin
    if (sat_restart) begin
      sat_stub   <= '0;
      sat_adding <= 1'b1;
    end else if (seq_end) begin
      sat_adding <= 1'b0;
    end else if (sat_adding) begin
      sat_stub <= sat_stub + 16'd2;
    end
  end

  // Timestamps near slice carries half of the time
  function automatic logic [47:0] corner_ts();
    logic [47:0] ts = {16'(random32()), random32()};
    if (chance(50)) begin
      ts = ts | ((48'd1 << random_range(6, 47)) - 48'd1);
      ts = ts - 48'(random_range(0, 2048));
    end
    return ts;
  endfunction

  // Key store stub: answers three cycles after the request
  always @(negedge clk) begin
    key_ack <= 1'b0;
    key_ok  <= 1'b0;
    if (!rst_n) key_wait = 0;
    if (key_wait > 0) begin
      if (seq_end) key_end_seen = 1'b1;
      key_wait--;
      if (key_wait == 0) begin
        key_ack <= 1'b1;
        key_ok  <= key_job.key_ok && !key_slot_bad[slot] && !key_end_seen;
      end
    end
    if (key_req) begin
      key_wait = 3;
      key_end_seen = 1'b0;
      key_job = jobs[int'(seq_desc[32*5+16+:16])];
    end
  end

  task automatic clear_pulses();
    {fp_done, chk_done, ing_gap, cor_overrun, chk_overrun, zeroize_job, sat_restart} = '0;
    dp_strobe = 1'b0;
    dp_abort = 1'b0;
  endtask

  task automatic tick();
    @(negedge clk);
    main_strobe = 1'b0;
    main_abort  = 1'b0;
  endtask

  task automatic dp_tick();
    @(negedge clk);
    clear_pulses();
  endtask

  // Datapath stubs run each armed job's plan
  task automatic run_datapath();
    forever begin
      Job job;
      int t_fp, t_chk, t_resid, t_event, t_last, c;
      int strobe_at[$];
      @(negedge clk);
      if (!(rst_n && seq_arm && !seq_end)) continue;
      job = jobs[int'(seq_desc[32*5+16+:16])];
      scenario_seen[job.scenario]++;

      // Armed, before the binding
      repeat (random_range(
          1, 8
      )) begin
        dp_tick();
        if (!seq_arm) break;
      end
      if (!seq_arm) continue;

      // An end request in the cycle in which the binding arrives, or one cycle
      // before it while the binding is already made. Either way the job
      // binds and ends as a bound job.
      if (job.scenario inside {SC_ABORT_AT_BIND, SC_ABORT_BEFORE_BIND, SC_ZEROIZE_AT_BIND,
                               SC_ZEROIZE_BEFORE_BIND}) begin
        bit ahead;
        bit by_zeroize;
        ahead = job.scenario inside {SC_ABORT_BEFORE_BIND, SC_ZEROIZE_BEFORE_BIND};
        by_zeroize = job.scenario inside {SC_ZEROIZE_AT_BIND, SC_ZEROIZE_BEFORE_BIND};
        dp_strobe = 1'b1;
        exp_frames++;
        if (ahead) begin
          if (by_zeroize) zeroize_job = 1'b1;
          else dp_abort = 1'b1;
        end
        dp_tick();
        checks++;
        if (!ing_bind) fail($sformatf("job %0d: the ingress stub did not bind", job.index));
        job.bound = 1'b1;
        job.frame_ts = ing_frame_ts;
        job.sat = 16'(random32());
        sat_live = 1'b0;
        sat_fixed = job.sat;
        if (!ahead) begin
          if (by_zeroize) zeroize_job = 1'b1;
          else dp_abort = 1'b1;
        end
        dp_tick();
        while (seq_arm) dp_tick();
        repeat (random_range(0, 6)) dp_tick();
        continue;
      end

      if (job.scenario == SC_ZEROIZE_ARMED || job.scenario == SC_ABORT_ARMED) begin
        if (job.scenario == SC_ZEROIZE_ARMED) zeroize_job = 1'b1;
        else dp_abort = 1'b1;
        dp_tick();
        while (seq_arm) dp_tick();
        continue;
      end
      dp_strobe = 1'b1;
      exp_frames++;
      dp_tick();
      while (!ing_bind) dp_tick();
      job.bound = 1'b1;
      job.frame_ts = ing_frame_ts;

      // Bound: results and events at planned cycles
      job.sat = 16'(random32());
      job.fp_q10 = chance(30) ? 22'(random_range(-1024, 1024)) :
          22'(random_range(-1024, 1047552 + 1024));
      job.peak = 11'(random32());
      job.floor_value = random32();
      job.thr = random32();
      job.resid = 16'(random_range(-512, 512));
      job.reason = chance(50) ? 6'd0 : 6'(random32());
      job.span_reason = chance(50) ? 3'd0 : 3'(random32());
      job.span_beats = chance(30) ? 5'd0 : 5'(random_range(2, 16));
      job.n = 16'(random32());
      job.e_fp = random32();
      job.early = random32();
      job.agree = 7'(random32());
      job.disp = 7'(random32());
      job.cnt = 16'(random32());
      job.t_i = 26'(random32());
      job.t_q = 26'(random32());
      if (job.scenario inside {SC_ABORT_SAT, SC_ZEROIZE_SAT}) begin
        sat_live = 1'b1;
        sat_restart = 1'b1;
      end else begin
        sat_live  = 1'b0;
        sat_fixed = job.sat;
      end
      fp_q10 = job.fp_q10;
      fp_peak_lag = job.peak;
      fp_floor = job.floor_value;
      fp_thr = job.thr;
      chk_reason = job.reason;
      chk_span_reason = job.span_reason;
      chk_span_beats = job.span_beats;
      chk_n = job.n;
      chk_e_fp = job.e_fp;
      chk_early = job.early;
      chk_agree = job.agree;
      chk_disp = job.disp;
      chk_cnt = job.cnt;
      chk_t_i = job.t_i;
      chk_t_q = job.t_q;
      resid_valid = 1'b0;
      resid_q10 = 16'hXXXX;
      fp_busy = (VERIFY == 0);
      t_fp = random_range(8, 40);
      t_chk = chance(20) ? t_fp : random_range(8, 40);
      t_resid = random_range(2, t_fp);
      t_last = (t_fp > t_chk) ? t_fp : t_chk;
      if (job.scenario == SC_NO_PATH && VERIFY == 0) t_chk = t_fp + 20;
      t_event   = random_range(4, 7);
      strobe_at = {};
      for (int s = 0; s < job.strobes_planned; s++) strobe_at.push_back(1 + 2 * s);
      c = 0;
      while (seq_arm) begin
        c++;
        if (c == t_resid) begin
          resid_valid = 1'b1;
          resid_q10 = job.resid;
        end
        if (c == t_fp) begin
          fp_done = 1'b1;
          fp_no_path = (job.scenario == SC_NO_PATH);
        end
        if (c == t_chk) chk_done = 1'b1;
        if (c == t_event) begin
          case (job.scenario)
            SC_GAP: ing_gap = 1'b1;
            SC_COR_OVERRUN: cor_overrun = 1'b1;
            SC_CHK_OVERRUN: chk_overrun = 1'b1;
            SC_ZEROIZE_RUN, SC_ZEROIZE_SAT: zeroize_job = 1'b1;
            SC_ABORT_RUN, SC_ABORT_SAT: dp_abort = 1'b1;
            default: ;
          endcase
        end
        if (job.scenario == SC_ABORT_AT_END && c == ((VERIFY != 0) ? t_chk : t_last)) begin
          dp_abort = 1'b1;
        end
        if (strobe_at.size() > 0 && strobe_at[0] == c) begin
          void'(strobe_at.pop_front());
          dp_strobe = 1'b1;
          job.strobes++;
          exp_in_job++;
        end
        dp_tick();
        if (c > 200) begin
          fail($sformatf("job %0d never ended", job.index));
          break;
        end
      end
      if (sat_live) begin
        dp_tick();
        job.sat = sat_stub;
      end
      if (job.scenario == SC_ABORT_LATE) begin
        repeat (job.late_delay) dp_tick();
        dp_abort = 1'b1;
        dp_tick();
      end
      if (job.scenario == SC_ABORT_OFFERED) begin
        dma_hold = 1'b1;
        while (!rec_valid) dp_tick();
        dp_tick();
        dp_abort = 1'b1;
        dp_tick();
        dma_hold = 1'b0;
      end
      repeat (random_range(0, 6)) dp_tick();
      fp_busy = 1'b0;
    end
  endtask

  // Push one job as the register slave would
  task automatic push_job(Job job);
    while (queue_count >= 4) tick();
    reg_desc = job.desc;
    reg_push = 1'b1;
    job.mf_gen = mf_gen_committed;
    job.fp_gen = fp_gen_committed;
    jobs[job.index] = job;
    pending.push_back(job);
    pushed++;
    @(negedge clk);
    reg_push = 1'b0;
    reg_desc = {32{random32()}};
    repeat (random_range(2, 4)) tick();
  endtask

  function automatic Job new_job(scenario_t scenario, int break_percent = 0, bit key_ok_value = 1);
    Job job = new();
    job.index = pushed;
    job.desc = make_desc(pushed, chance(break_percent));
    job.invalid = rules_broken(job.desc);
    job.key_ok = key_ok_value;
    job.scenario = scenario;
    job.strobes_planned = (scenario == SC_OK && chance(30)) ? random_range(1, 2) : 0;
    return job;
  endfunction

  task automatic wait_drained(int limit = 20000);
    int waited = 0;
    while ((pending.size() != 0 || queue_count != 0) && waited < limit) begin
      tick();
      waited++;
    end
    if (waited >= limit) fail($sformatf("%0d jobs never produced a record", pending.size()));
    repeat (5) tick();
  endtask

  task automatic test_normal();
    $display("test: jobs in order with every outcome");
    for (int k = 0; k < 8; k++) push_job(new_job(SC_OK));
    wait_drained();
    for (int s = SC_NO_PATH; s <= SC_ZEROIZE_RUN; s++) begin
      push_job(new_job(scenario_t'(s)));
      push_job(new_job(SC_OK));
    end
    wait_drained();
  endtask

  task automatic test_invalid();
    $display("test: validation rules");
    for (int k = 0; k < 120; k++) push_job(new_job(SC_OK, 70));
    wait_drained(60000);
  endtask

  task automatic test_key();
    $display("test: key refused");
    push_job(new_job(SC_OK, 0, 0));
    push_job(new_job(SC_OK));
    push_job(new_job(SC_OK, 0, 0));
    wait_drained();
  endtask

  task automatic test_abort();
    $display("test: abort with queued jobs");
    push_job(new_job(SC_ABORT_RUN));
    for (int k = 0; k < 3; k++) push_job(new_job(SC_OK));
    wait_drained();
    push_job(new_job(SC_ABORT_ARMED));
    push_job(new_job(SC_OK, 50));
    push_job(new_job(SC_OK, 0, 0));
    wait_drained();
    $display("test: abort at a natural end and after the hand-off");
    push_job(new_job(SC_ABORT_AT_END));
    push_job(new_job(SC_OK));
    wait_drained();
    push_job(new_job(SC_ABORT_OFFERED));
    push_job(new_job(SC_OK));
    push_job(new_job(SC_OK));
    wait_drained();

    // An abort with nothing queued does nothing
    main_abort = 1'b1;
    tick();
    push_job(new_job(SC_OK));
    wait_drained();

    // Abort while the head job waits for admission
    ring_hold = 30;
    repeat (2) tick();
    push_job(new_job(SC_OK));
    push_job(new_job(SC_OK));
    repeat (10) tick();
    main_abort = 1'b1;
    tick();
    while (!ring_free) tick();
    push_job(new_job(SC_OK));
    wait_drained();

    // Abort while the key check is in flight
    push_job(new_job(SC_OK));
    while (!key_req) tick();
    tick();
    main_abort = 1'b1;
    tick();
    push_job(new_job(SC_OK));
    wait_drained();
  endtask

  // Sweep an abort across the cycles after a natural end, so that one lands
  // in the cycle the record is packed and one in the cycle it is offered
  task automatic test_abort_sweep();
    $display("test: abort swept across the record hand-off");
    for (int delay = 0; delay < 12; delay++) begin
      Job job = new_job(SC_ABORT_LATE);
      job.late_delay = delay;
      ready_percent  = 100;
      push_job(job);
      push_job(new_job(SC_OK));
      wait_drained();
    end
    ready_percent = 70;
  endtask

  // End requests that meet the binding, and SAT_CNT of jobs whose saturated
  // pairs run up to the abort or zeroize
  task automatic test_bind_races();
    $display("test: abort and zeroize at the binding, and the saturation count at the end");
    for (int s = SC_ABORT_AT_BIND; s <= SC_ZEROIZE_SAT; s++) begin
      for (int k = 0; k < 3; k++) begin
        // An abort also ends every queued job, so each pair drains first
        push_job(new_job(scenario_t'(s)));
        push_job(new_job(SC_OK));
        wait_drained();
      end
    end
  endtask

  // A job counts from its push until the DMA takes its record
  task automatic test_queue_count();
    logic [15:0] seq_before;
    int records_before;
    $display("test: queue count while a formed record waits for the DMA");
    dma_hold = 1'b1;
    push_job(new_job(SC_OK));
    while (!rec_valid) tick();
    repeat (10) tick();
    checks++;
    if (queue_count != 3'd1) begin
      fail($sformatf("QUEUE %0d while the only record waits, expected 1", queue_count));
    end

    // Fill the queue behind the waiting record
    for (int k = 0; k < 3; k++) push_job(new_job(SC_OK));
    checks++;
    if (queue_count != 3'd4) fail($sformatf("QUEUE %0d with four jobs, expected 4", queue_count));

    // Push once more, which the sequencer must drop
    seq_before = next_seq;
    reg_desc   = {32{random32()}};
    reg_push   = 1'b1;
    tick();
    reg_push = 1'b0;
    repeat (3) tick();
    checks++;
    if (queue_count != 3'd4 || next_seq != seq_before) fail("push into a full queue was taken");

    // Release the DMA and watch the count fall at the handshake
    records_before = records;
    dma_hold = 1'b0;
    while (records == records_before) begin
      @(negedge clk);
      #0.1;
      checks++;
      if (records == records_before && queue_count != 3'd4) begin
        fail($sformatf("QUEUE %0d before the DMA took the record, expected 4", queue_count));
      end
    end
    checks++;
    if (queue_count != 3'd3) begin
      fail($sformatf("QUEUE %0d after the DMA took the record, expected 3", queue_count));
    end
    wait_drained();
  endtask

  task automatic test_strobes_and_ring();
    $display("test: strobes while idle, in a job and while the ring is full");
    repeat (5) tick();
    for (int k = 0; k < 3; k++) begin
      main_strobe = 1'b1;
      exp_ignored++;
      repeat (3) tick();
    end
    begin
      Job job = new_job(SC_OK);
      job.strobes_planned = 3;
      push_job(job);
    end
    wait_drained();
    ring_hold = 60;
    repeat (2) tick();
    push_job(new_job(SC_OK));
    repeat (30) tick();
    checks++;
    if (seq_arm) fail("job armed with the record ring full");
    for (int k = 0; k < 2; k++) begin
      main_strobe = 1'b1;
      exp_missed++;
      repeat (3) tick();
    end
    wait_drained();

    // Waiting for the DMA or a table build is not waiting for the ring
    mf_gen_committed = mf_gen_committed + 1'b1;
    mf_building = 1'b1;
    build_hold = 60;
    push_job(new_job(SC_OK));
    repeat (20) tick();
    main_strobe = 1'b1;
    exp_ignored++;
    tick();
    wait_drained();
    src_hold = 80;
    push_job(new_job(SC_OK));
    repeat (20) tick();
    main_strobe = 1'b1;
    exp_ignored++;
    tick();
    wait_drained();
  endtask

  task automatic test_generations();
    $display("test: table generations block admission until built");
    mf_gen_committed = 4'd3;
    mf_building = 1'b1;
    build_hold = 50;
    push_job(new_job(SC_OK));
    repeat (40) tick();
    checks++;
    if (seq_arm) fail("job armed while its MF generation was building");
    while (mf_building) tick();
    fp_gen_committed = 4'd9;
    fp_building = 1'b1;
    push_job(new_job(SC_OK));
    repeat (100) tick();
    fp_building = 1'b0;
    wait_drained();
  endtask

  task automatic test_random();
    $display("test: random mix under backpressure");
    for (int k = 0; k < 150; k++) begin
      scenario_t s = chance(60) ? SC_OK : scenario_t'(random_range(SC_NO_PATH, SC_ABORT_AT_END));
      ready_percent = random_range(10, 100);
      if (chance(10)) ring_hold = random_range(5, 80);
      push_job(new_job(s, 10, chance(95)));
      if (chance(15)) begin
        mf_gen_committed = mf_gen_committed + 1'b1;
        mf_building = 1'b1;
        build_hold = random_range(0, 60);
      end
    end
    wait_drained(100000);
  endtask

  task automatic test_reset();
    $display("test: reset with jobs queued, then a push in the first cycle after it");

    // Plan no edges in these jobs, because an edge that the reset swallows is
    // counted nowhere and would leave the expected CNT_IN_JOB one high
    for (int k = 0; k < 3; k++) begin
      Job job = new_job(SC_OK);
      job.strobes_planned = 0;
      push_job(job);
    end
    while (!seq_bound) tick();
    repeat (3) tick();
    rst_n = 1'b0;
    lost_in_reset += pending.size();
    pending = {};
    expect_seq = 0;
    #0.1;
    checks++;
    if (seq_arm || seq_end || rec_valid || queue_count != 0 || key_req) begin
      fail("sequencer outputs active in reset");
    end
    fp_busy = 1'b0;
    resid_valid = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    checks++;
    if (next_seq != 0 || queue_count != 0) fail("queue not empty after reset");
    push_job(new_job(SC_OK));
    push_job(new_job(SC_OK));
    wait_drained();
  endtask

  // Only an enabled block's address must be aligned
  task automatic test_block_addresses();
    $display("test: unaligned block addresses with each enable");
    for (int k = 0; k < 8; k++) begin
      Job job = new_job(SC_OK);
      logic [1023:0] desc = job.desc;
      put(desc, 0, 8, 1, k % 2);
      put(desc, 0, 9, 1, (k / 2) % 2);
      put(desc, 22, 0, 3, random_range(1, 7));
      put(desc, 24, 0, 3, random_range(1, 7));
      job.desc = desc;
      job.invalid = rules_broken(desc);
      push_job(job);
    end
    wait_drained();
  endtask

  // Both sides of the least STS offset of every DC length
  task automatic test_dc_offsets();
    $display("test: least STS offset at each DC_LOG2 and without DC removal");
    for (int dc_log2 = 3; dc_log2 <= 10; dc_log2++) begin
      for (int above = 0; above < 2; above++) begin
        Job job = new_job(SC_OK);
        logic [1023:0] desc = job.desc;
        int least = (dc_log2 < 4) ? 16 : (1 << dc_log2) + 16;
        put(desc, 0, 10, 1, dc_log2 >= 4);
        put(desc, 0, 12, 4, dc_log2);
        put(desc, 1, 16, 16, least - 1 + above);
        job.desc = desc;
        job.invalid = rules_broken(desc);
        checks++;
        if (job.invalid != !above) begin
          fail($sformatf("STS_OFFSET %0d at DC_LOG2 %0d planned as %s", least - 1 + above, dc_log2,
                         job.invalid ? "invalid" : "valid"));
        end
        push_job(job);
      end
    end
    wait_drained();
  endtask

  // Commit a tap set as the matched filter does: the generation steps and the
  // taps hold still while the tables build
  task automatic commit_taps(logic [127:0] taps);
    while (mf_building) tick();
    mf_taps = taps;
    mf_gen_committed = mf_gen_committed + 1'b1;
    mf_building = 1'b1;
    // The hold counts down at this same falling edge, so a hold of 1 would
    // clear BUILDING before the design ever saw it
    build_hold = random_range(2, 20);
    tick();
    while (mf_building) tick();
  endtask

  // One descriptor per span rule on each side of its boundary, with the
  // verdict of the reference model. Tap writes that are not committed follow
  // every commit, so the job must use the reach of the committed set.
  task automatic test_span_rules();
    string path;
    string name;
    int file;
    int count;
    int invalid;
    int cases;
    logic [127:0] taps;
    logic [127:0] committed;
    logic [1023:0] desc;
    if (!$value$plusargs("span_cases=%s", path)) begin
      fail("no +span_cases file given");
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    $display("test: span validation rules from %s", path);
    cases = 0;
    committed = mf_taps;
    while (!$feof(
        file
    )) begin
      Job job;
      count = $fscanf(file, "%s %d %h %h\n", name, invalid, taps, desc);
      if (count != 4) break;
      job = new_job(SC_OK);
      if (taps !== committed && chance(50)) begin
        // Push in the first cycle of the build, when the generation has just stepped
        while (mf_building) tick();
        mf_taps = taps;
        mf_gen_committed = mf_gen_committed + 1'b1;
        mf_building = 1'b1;
        build_hold = random_range(2, 20);
        committed = taps;
      end else begin
        if (taps !== committed) begin
          commit_taps(taps);
          committed = taps;
        end
        while (mf_building) tick();
        mf_taps = chance(50) ? {random32(), random32(), random32(), random32()} : committed;
      end
      job.desc = desc;
      job.desc[32*5+16+:16] = 16'(pushed);
      job.invalid = invalid[0];
      $display("span case %s: job %0d, %s", name, job.index, invalid ? "INVALID" : "valid");
      push_job(job);
      cases++;
      if (cases % 4 == 0) wait_drained();
    end
    $fclose(file);
    wait_drained();
    checks++;
    if (cases < 20) fail($sformatf("only %0d span cases read from %s", cases, path));
    else $display("test: %0d span cases pushed", cases);
    commit_taps('0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'h9E37_79B9 ^ seed;
    errors = 0;
    checks = 0;
    cycle = 0;
    pushed = 0;
    lost_in_reset = 0;
    records = 0;
    expect_seq = 0;
    ready_percent = 70;
    dma_hold = 1'b0;
    src_busy_left = 0;
    key_wait = 0;
    foreach (key_slot_bad[k]) key_slot_bad[k] = 1'b0;
    {exp_frames, exp_ignored, exp_in_job, exp_missed} = '0;
    {got_frames, got_ignored, got_in_job, got_missed, got_irq_missed, got_verdicts} = '0;
    foreach (scenario_seen[k]) scenario_seen[k] = 0;
    // Give the asynchronous reset a falling edge from any initial state
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    reg_desc = '0;
    reg_push = 1'b0;
    main_abort = 1'b0;
    main_strobe = 1'b0;
    mf_gen_committed = 4'd0;
    mf_building = 1'b0;
    fp_gen_committed = 4'd0;
    fp_building = 1'b0;
    clear_pulses();
    main_strobe = 1'b0;
    main_abort = 1'b0;
    fp_no_path = 1'b0;
    sat_fixed = '0;
    sat_live = 1'b0;
    sat_restart = 1'b0;
    {fp_q10, fp_peak_lag, fp_floor, fp_thr} = '0;
    {chk_reason, chk_n, chk_e_fp, chk_early, chk_agree, chk_disp, chk_cnt, chk_t_i, chk_t_q} = '0;
    {chk_span_reason, chk_span_beats} = '0;
    mf_taps = '0;
    fp_busy = 1'b0;
    resid_valid = 1'b0;
    resid_q10 = '0;
    ring_hold = 0;
    build_hold = 0;
    src_hold = 0;
    src_busy = 1'b0;
    rec_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      run_datapath();
    join_none
    test_normal();
    test_invalid();
    test_key();
    test_abort();
    test_abort_sweep();
    test_bind_races();
    test_queue_count();
    test_strobes_and_ring();
    test_generations();
    test_random();
    test_reset();
    test_block_addresses();
    test_dc_offsets();
    test_span_rules();
    repeat (20) tick();

    // Totals
    checks += 6;
    if (records + lost_in_reset != pushed) begin
      fail($sformatf(
           "%0d records for %0d jobs, %0d dropped by reset", records, pushed, lost_in_reset));
    end
    if (got_verdicts != records) fail($sformatf("%0d verdict interrupts", got_verdicts));
    if (got_frames != exp_frames)
      fail($sformatf("CNT_FRAMES %0d, expected %0d", got_frames, exp_frames));
    if (got_in_job != exp_in_job)
      fail($sformatf("CNT_IN_JOB %0d, expected %0d", got_in_job, exp_in_job));
    if (got_missed != exp_missed || got_irq_missed != exp_missed) begin
      fail($sformatf("CNT_MISSED %0d, expected %0d", got_missed, exp_missed));
    end
    if (got_ignored != exp_ignored) begin
      fail($sformatf("CNT_IGNORED %0d, expected %0d", got_ignored, exp_ignored));
    end
    for (int s = 0; s < SC_COUNT; s++) $display("scenario %0d ran %0d times", s, scenario_seen[s]);
    $display("mrm_seq_tb: %0d jobs, %0d records, %0d checks, %0d errors", pushed, records, checks,
             errors);
    if (errors == 0 && records > 300) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
