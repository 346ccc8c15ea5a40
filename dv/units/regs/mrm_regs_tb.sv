// Register slave testbench

`timescale 1ns / 1ps

module mrm_regs_tb;

  parameter int VERIFY = 0;

  // Register map as the interface specification lists it
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrConfig = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrDmaErr = 12'h018;
  localparam logic [11:0] AddrCntFrames = 12'h020;
  localparam logic [11:0] AddrCntIgnored = 12'h024;
  localparam logic [11:0] AddrCntInJob = 12'h028;
  localparam logic [11:0] AddrCntMissed = 12'h02C;
  localparam logic [11:0] AddrCntRecords = 12'h030;
  localparam logic [11:0] AddrCntSat = 12'h034;
  localparam logic [11:0] AddrDescPush = 12'h040;
  localparam logic [11:0] AddrQueue = 12'h044;
  localparam logic [11:0] AddrDesc0 = 12'h080;
  localparam logic [11:0] AddrRingBaseLo = 12'h100;
  localparam logic [11:0] AddrRingBaseHi = 12'h104;
  localparam logic [11:0] AddrRingSize = 12'h108;
  localparam logic [11:0] AddrRingWr = 12'h10C;
  localparam logic [11:0] AddrRingRd = 12'h110;
  localparam logic [11:0] AddrMfTap0 = 12'h200;
  localparam logic [11:0] AddrMfCommit = 12'h240;
  localparam logic [11:0] AddrFpTpl0 = 12'h280;
  localparam logic [11:0] AddrFpTpl1 = 12'h2A0;
  localparam logic [11:0] AddrFpCommit = 12'h2C0;
  localparam logic [11:0] AddrKeyStage0 = 12'h300;
  localparam logic [11:0] AddrKeyCmd = 12'h310;
  localparam logic [11:0] AddrKeyStatus = 12'h314;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  typedef enum int {
    ACC_NONE,
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C
  } access_t;

  logic          clk;
  logic          rst_n;

  logic          awvalid;
  logic          awready;
  logic [  11:0] awaddr;
  logic          wvalid;
  logic          wready;
  logic [  31:0] wdata;
  logic [   3:0] wstrb;
  logic          bvalid;
  logic          bready;
  logic [   1:0] bresp;
  logic          arvalid;
  logic          arready;
  logic [  11:0] araddr;
  logic          rvalid;
  logic          rready;
  logic [  31:0] rdata;
  logic [   1:0] rresp;
  logic          irq;

  // Unit stubs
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
  logic          mf_tap_we;
  logic [   3:0] mf_tap_idx;
  logic [   7:0] mf_tap_wdata;
  logic          mf_commit;
  logic [ 127:0] mf_taps;
  logic [   3:0] mf_gen_active;
  logic [   3:0] mf_gen_committed;
  logic          mf_pending;
  logic          mf_building;
  logic          fp_tpl_we;
  logic [   3:0] fp_tpl_idx;
  logic [   7:0] fp_tpl_wdata;
  logic          fp_commit;
  logic [ 127:0] fp_tpl;
  logic [   3:0] fp_gen_active;
  logic [   3:0] fp_gen_committed;
  logic          fp_pending;
  logic          fp_building;
  logic          key_stage_we;
  logic [   1:0] key_stage_idx;
  logic [  31:0] key_stage_wdata;
  logic          key_cmd_we;
  logic [  10:0] key_cmd;
  logic [   7:0] sts_loaded;
  logic [   7:0] sts_exhausted;
  logic          sts_busy;
  logic [  63:0] ring_base;
  logic [  15:0] ring_size;
  logic [  15:0] ring_rd;
  logic          ring_clear;
  logic [  15:0] ring_wr;
  logic          dma_busy;
  logic          rec_written;
  logic          block_done;
  logic          dma_err;
  logic [  15:0] err_seq;
  logic [   1:0] err_kind;
  logic [   1:0] sat_inc;

  mrm_regs #(
      .VERIFY(VERIFY)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_awaddr      (awaddr),
      .s_axil_awprot      (3'd0),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (wstrb),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_bresp       (bresp),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_araddr      (araddr),
      .s_axil_arprot      (3'd0),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .irq                (irq),
      .reg_desc           (reg_desc),
      .reg_push           (reg_push),
      .reg_abort          (reg_abort),
      .seq_queue_count    (queue_count),
      .seq_next_seq       (next_seq),
      .seq_armed          (armed),
      .seq_running        (running),
      .seq_slot_busy      (slot_busy),
      .seq_slot           (slot),
      .seq_cnt_frames     (cnt_frames),
      .seq_cnt_ignored    (cnt_ignored),
      .seq_cnt_in_job     (cnt_in_job),
      .seq_cnt_missed     (cnt_missed),
      .seq_irq_verdict    (irq_verdict),
      .seq_irq_missed     (irq_missed),
      .reg_mf_tap_we      (mf_tap_we),
      .reg_mf_tap_idx     (mf_tap_idx),
      .reg_mf_tap_wdata   (mf_tap_wdata),
      .reg_mf_commit      (mf_commit),
      .mf_taps            (mf_taps),
      .mf_gen_active      (mf_gen_active),
      .mf_gen_committed   (mf_gen_committed),
      .mf_pending         (mf_pending),
      .mf_building        (mf_building),
      .reg_fp_tpl_we      (fp_tpl_we),
      .reg_fp_tpl_idx     (fp_tpl_idx),
      .reg_fp_tpl_wdata   (fp_tpl_wdata),
      .reg_fp_commit      (fp_commit),
      .fp_tpl             (fp_tpl),
      .fp_gen_active      (fp_gen_active),
      .fp_gen_committed   (fp_gen_committed),
      .fp_pending         (fp_pending),
      .fp_building        (fp_building),
      .reg_key_stage_we   (key_stage_we),
      .reg_key_stage_idx  (key_stage_idx),
      .reg_key_stage_wdata(key_stage_wdata),
      .reg_key_cmd_we     (key_cmd_we),
      .reg_key_cmd        (key_cmd),
      .sts_loaded         (sts_loaded),
      .sts_exhausted      (sts_exhausted),
      .sts_busy           (sts_busy),
      .reg_ring_base      (ring_base),
      .reg_ring_size      (ring_size),
      .reg_ring_rd        (ring_rd),
      .reg_ring_clear     (ring_clear),
      .dma_ring_wr        (ring_wr),
      .dma_busy           (dma_busy),
      .dma_irq_rec_written(rec_written),
      .dma_irq_block_done (block_done),
      .dma_irq_err        (dma_err),
      .dma_err_seq        (err_seq),
      .dma_err_kind       (err_kind),
      .ing_sat_inc        (sat_inc)
  );

  // Reference register model
  logic   [31:0] m_desc          [32];
  logic   [ 4:0] m_irq_status;
  logic   [ 4:0] m_irq_enable;
  logic   [18:0] m_err_info;
  logic   [63:0] m_ring_base;
  logic   [15:0] m_ring_size;
  logic   [15:0] m_ring_rd;
  logic   [ 7:0] m_taps          [16];
  logic   [ 7:0] m_tpl           [16];
  logic   [31:0] m_cnt           [ 6];
  int            m_push;
  int            m_abort;
  int            m_mf_commit;
  int            m_fp_commit;
  int            m_ring_clear;
  logic   [31:0] m_key_stage     [ $];
  logic   [10:0] m_key_cmd       [ $];

  // Observed unit-side traffic
  logic   [ 7:0] stub_taps       [16];
  logic   [ 7:0] stub_tpl        [16];
  int            seen_push;
  int            seen_abort;
  int            seen_mf_commit;
  int            seen_fp_commit;
  int            seen_ring_clear;
  logic   [31:0] seen_key_stage  [ $];
  logic   [10:0] seen_key_cmd    [ $];
  logic   [31:0] key_words       [ $];

  bit            write_busy;
  bit            skip_align;
  int            errors;
  int            checks;
  logic   [31:0] rng;
  int            ready_percent;
  longint        cycle;

  function automatic logic [31:0] random32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int percent);
    return (random32() % 100) < percent;
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_equal(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
    end
  endtask

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Unit stubs follow the pulses from the slave
  always @(posedge clk) begin
    if (mf_tap_we) stub_taps[mf_tap_idx] <= mf_tap_wdata;
    if (fp_tpl_we) stub_tpl[fp_tpl_idx] <= fp_tpl_wdata;
    if (reg_push) seen_push++;
    if (reg_abort) seen_abort++;
    if (mf_commit) seen_mf_commit++;
    if (fp_commit) seen_fp_commit++;
    if (ring_clear) seen_ring_clear++;
    if (key_stage_we) seen_key_stage.push_back({key_stage_idx, 30'd0} ^ key_stage_wdata);
    if (key_cmd_we) seen_key_cmd.push_back(key_cmd);
  end

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      mf_taps[8*k+:8] = stub_taps[k];
      fp_tpl[8*k+:8]  = stub_tpl[k];
    end
  end

  // Key words must never appear on the read bus
  always @(posedge clk) begin
    if (rvalid && rready) begin
      foreach (key_words[k]) begin
        if (key_words[k] == rdata) fail($sformatf("key word 0x%08h on read data", rdata));
      end
    end
  end

  // Compare the interrupt level only once reset was seen. From random initial
  // state the clock can fall at time zero, before the first reset.
  bit reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Interrupt level follows the model
  always @(negedge clk) begin
    if (reset_seen && rst_n && !write_busy && irq !== |(m_irq_status & m_irq_enable)) begin
      fail($sformatf("irq %0b with status %0h enable %0h", irq, m_irq_status, m_irq_enable));
    end
  end

  function automatic access_t access_of(logic [11:0] addr);
    logic [11:0] a = {addr[11:2], 2'b00};
    if (a >= AddrDesc0 && a <= 12'h0FC) return ACC_RW;
    if (a >= AddrMfTap0 && a <= 12'h23C) return ACC_RW;
    if (a >= AddrFpTpl0 && a <= 12'h2BC) return ACC_RW;
    if (a >= AddrKeyStage0 && a <= 12'h30C) return ACC_WO;
    case (a)
      AddrId, AddrConfig, AddrStatus, AddrDmaErr, AddrCntFrames, AddrCntIgnored, AddrCntInJob,
      AddrCntMissed, AddrCntRecords, AddrCntSat, AddrQueue, AddrRingWr, AddrKeyStatus:
      return ACC_RO;
      AddrCtrl, AddrDescPush, AddrKeyCmd: return ACC_WO;
      AddrIrqStatus: return ACC_W1C;
      AddrIrqEnable, AddrRingBaseLo, AddrRingBaseHi, AddrRingSize, AddrRingRd, AddrMfCommit,
      AddrFpCommit:
      return ACC_RW;
      default: return ACC_NONE;
    endcase
  endfunction

  // Expected read data and response
  task automatic model_read(input logic [11:0] addr, output logic [31:0] data,
                            output logic [1:0] resp);
    logic [11:0] a = {addr[11:2], 2'b00};
    data = 32'd0;
    resp = Okay;
    if (access_of(a) == ACC_NONE) begin
      resp = SlvErr;
    end else if (a >= AddrDesc0 && a <= 12'h0FC) begin
      data = m_desc[(a-AddrDesc0)>>2];
    end else if (a >= AddrMfTap0 && a <= 12'h23C) begin
      data = {24'd0, m_taps[(a-AddrMfTap0)>>2]};
    end else if (a >= AddrFpTpl0 && a <= 12'h2BC) begin
      data = {24'd0, m_tpl[(a-AddrFpTpl0)>>2]};
    end else begin
      case (a)
        AddrId: data = 32'h4D52_4D01;
        AddrConfig: data = {16'd1024, 8'd128, 7'd0, 1'(VERIFY)};
        AddrStatus:
        data = {23'd0, fp_pending, mf_pending, sts_busy, dma_busy, running, armed, queue_count};
        AddrIrqStatus: data = {27'd0, m_irq_status};
        AddrIrqEnable: data = {27'd0, m_irq_enable};
        AddrDmaErr: data = {13'd0, m_err_info};
        AddrCntFrames: data = m_cnt[0];
        AddrCntIgnored: data = m_cnt[1];
        AddrCntInJob: data = m_cnt[2];
        AddrCntMissed: data = m_cnt[3];
        AddrCntRecords: data = m_cnt[4];
        AddrCntSat: data = m_cnt[5];
        AddrQueue: data = {next_seq, 13'd0, queue_count};
        AddrRingBaseLo: data = m_ring_base[31:0];
        AddrRingBaseHi: data = m_ring_base[63:32];
        AddrRingSize: data = {16'd0, m_ring_size};
        AddrRingWr: data = {16'd0, ring_wr};
        AddrRingRd: data = {16'd0, m_ring_rd};
        AddrMfCommit: data = {22'd0, mf_building, mf_pending, mf_gen_committed, mf_gen_active};
        AddrFpCommit: data = {22'd0, fp_building, fp_pending, fp_gen_committed, fp_gen_active};
        AddrKeyStatus: data = {15'd0, sts_busy, sts_exhausted, sts_loaded};
        default: data = 32'd0;
      endcase
    end
  endtask

  // Expected write response, and the write applied to the model
  task automatic model_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic [1:0] resp);
    logic [11:0] a = {addr[11:2], 2'b00};
    access_t acc = access_of(a);
    bit idle = (queue_count == 0) && !armed && !running && !dma_busy;
    int actions = data[8] + data[9] + data[10];
    resp = Okay;
    if (strb != 4'hF || acc == ACC_NONE || acc == ACC_RO) resp = SlvErr;
    else if (a >= AddrMfTap0 && a <= 12'h23C && mf_pending) resp = SlvErr;
    else if (a >= AddrFpTpl0 && a <= 12'h2BC && fp_pending) resp = SlvErr;
    else if (a == AddrMfCommit && data[0] && mf_pending) resp = SlvErr;
    else if (a == AddrFpCommit && data[0] && fp_pending) resp = SlvErr;
    else if (a == AddrDescPush && queue_count >= 4) resp = SlvErr;
    else if (a == AddrKeyCmd && actions > 1) resp = SlvErr;
    else if (a == AddrKeyCmd && data[8] && sts_busy) resp = SlvErr;
    else if (a == AddrKeyCmd && data[8] && slot_busy && data[2:0] == slot) resp = SlvErr;
    else if ((a == AddrRingBaseLo || a == AddrRingBaseHi || a == AddrRingSize) && !idle)
      resp = SlvErr;
    else if (a == AddrRingSize && data[15:0] < 2) resp = SlvErr;
    else if (a == AddrRingRd && data[15:0] >= m_ring_size) resp = SlvErr;
    if (resp != Okay) return;

    if (a >= AddrDesc0 && a <= 12'h0FC) m_desc[(a-AddrDesc0)>>2] = data;
    else if (a >= AddrMfTap0 && a <= 12'h23C) m_taps[(a-AddrMfTap0)>>2] = data[7:0];
    else if (a >= AddrFpTpl0 && a <= 12'h2BC) m_tpl[(a-AddrFpTpl0)>>2] = data[7:0];
    else if (a >= AddrKeyStage0 && a <= 12'h30C) begin
      m_key_stage.push_back({a[3:2], 30'd0} ^ data);
      key_words.push_back(data);
    end else begin
      case (a)
        AddrCtrl: if (data[0]) m_abort++;
        AddrIrqStatus: begin
          m_irq_status &= ~data[4:0];
          if (data[2]) m_err_info = 19'd0;
        end
        AddrIrqEnable: m_irq_enable = data[4:0];
        AddrDescPush: m_push++;
        AddrRingBaseLo: m_ring_base[31:0] = {data[31:6], 6'd0};
        AddrRingBaseHi: m_ring_base[63:32] = data;
        AddrRingSize: begin
          m_ring_size = data[15:0];
          m_ring_rd   = 16'd0;
          m_ring_clear++;
        end
        AddrRingRd: m_ring_rd = data[15:0];
        AddrMfCommit: if (data[0]) m_mf_commit++;
        AddrFpCommit: if (data[0]) m_fp_commit++;
        AddrKeyCmd: m_key_cmd.push_back(data[10:0]);
        default: ;
      endcase
    end
  endtask

  task automatic model_reset();
    foreach (m_desc[k]) m_desc[k] = 32'd0;
    foreach (m_taps[k]) m_taps[k] = 8'd0;
    foreach (m_tpl[k]) m_tpl[k] = 8'd0;
    foreach (m_cnt[k]) m_cnt[k] = 32'd0;
    m_irq_status = 5'd0;
    m_irq_enable = 5'd0;
    m_err_info   = 19'd0;
    m_ring_base  = 64'd0;
    m_ring_size  = 16'd2;
    m_ring_rd    = 16'd0;
  endtask

  // AXI4-Lite host, driving and sampling at the falling edge
  task automatic bus_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int order, output logic [1:0] resp);
    int aw_delay = (order == 1) ? 1 + random32() % 3 : 0;
    int w_delay = (order == 2) ? 1 + random32() % 3 : 0;
    if (!skip_align) @(negedge clk);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 12'hXXX;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = 32'hXXXX_XXXX;
      end
    join
    forever begin
      bready = chance(ready_percent);
      if (bvalid && bready) break;
      @(negedge clk);
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic bus_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    if (!skip_align) @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 12'hXXX;
    forever begin
      rready = chance(ready_percent);
      if (rvalid && rready) break;
      @(negedge clk);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Checked accesses
  task automatic check_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF);
    logic [1:0] want;
    logic [1:0] got;
    write_busy = 1'b1;
    bus_write(addr, data, strb, random32() % 3, got);
    model_write(addr, data, strb, want);
    write_busy = 1'b0;
    expect_equal($sformatf("bresp of write 0x%08h to 0x%03h", data, addr), got, want);
  endtask

  // Check a write against the model and against the outcome the specification states
  task automatic check_write_outcome(input logic [11:0] addr, input logic [31:0] data,
                                     input logic [1:0] specified);
    logic [1:0] want;
    logic [1:0] got;
    write_busy = 1'b1;
    bus_write(addr, data, 4'hF, random32() % 3, got);
    model_write(addr, data, 4'hF, want);
    write_busy = 1'b0;
    expect_equal($sformatf("bresp of write 0x%08h to 0x%03h", data, addr), got, want);
    expect_equal($sformatf("specified bresp of write 0x%08h to 0x%03h", data, addr), got,
                 specified);
  endtask

  task automatic check_read(input logic [11:0] addr);
    logic [31:0] want_data;
    logic [ 1:0] want_resp;
    logic [31:0] got_data;
    logic [ 1:0] got_resp;
    bus_read(addr, got_data, got_resp);
    model_read(addr, want_data, want_resp);
    expect_equal($sformatf("rresp at 0x%03h", addr), got_resp, want_resp);
    expect_equal($sformatf("rdata at 0x%03h", addr), got_data, want_data);
  endtask

  task automatic read_all();
    for (int a = 0; a < 12'h400; a += 4) check_read(12'(a));
    check_read(12'hFFC);
  endtask

  task automatic pulse(ref logic sig);
    sig <= 1'b1;
    @(posedge clk);
    sig <= 1'b0;
  endtask

  task automatic settle();
    repeat (3) @(posedge clk);
  endtask

  task automatic check_pulses();
    settle();
    expect_equal("push pulses", seen_push, m_push);
    expect_equal("abort pulses", seen_abort, m_abort);
    expect_equal("MF commit pulses", seen_mf_commit, m_mf_commit);
    expect_equal("fp commit pulses", seen_fp_commit, m_fp_commit);
    expect_equal("ring clear pulses", seen_ring_clear, m_ring_clear);
    expect_equal("key stage writes", seen_key_stage.size(), m_key_stage.size());
    foreach (m_key_stage[k]) begin
      if (k < seen_key_stage.size())
        expect_equal("key stage word", seen_key_stage[k], m_key_stage[k]);
    end
    expect_equal("key commands", seen_key_cmd.size(), m_key_cmd.size());
    foreach (m_key_cmd[k]) begin
      if (k < seen_key_cmd.size()) expect_equal("key command", seen_key_cmd[k], m_key_cmd[k]);
    end
    for (int k = 0; k < 16; k++) begin
      expect_equal($sformatf("MF tap %0d", k), stub_taps[k], m_taps[k]);
      expect_equal($sformatf("fp template %0d", k), stub_tpl[k], m_tpl[k]);
    end
    for (int k = 0; k < 32; k++) expect_equal("reg_desc", reg_desc[32*k+:32], m_desc[k]);
    expect_equal("reg_ring_base", ring_base, m_ring_base);
    expect_equal("reg_ring_size", ring_size, m_ring_size);
    expect_equal("reg_ring_rd", ring_rd, m_ring_rd);
  endtask

  task automatic idle_inputs();
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = 12'd0;
    wdata = 32'd0;
    wstrb = 4'd0;
    araddr = 12'd0;
    queue_count = 3'd0;
    next_seq = 16'd0;
    armed = 1'b0;
    running = 1'b0;
    slot_busy = 1'b0;
    slot = 3'd0;
    {cnt_frames, cnt_ignored, cnt_in_job, cnt_missed, irq_verdict, irq_missed} = 6'd0;
    mf_gen_active = 4'd0;
    mf_gen_committed = 4'd0;
    mf_pending = 1'b0;
    mf_building = 1'b0;
    fp_gen_active = 4'd0;
    fp_gen_committed = 4'd0;
    fp_pending = 1'b0;
    fp_building = 1'b0;
    sts_loaded = 8'd0;
    sts_exhausted = 8'd0;
    sts_busy = 1'b0;
    ring_wr = 16'd0;
    dma_busy = 1'b0;
    {rec_written, block_done, dma_err} = 3'd0;
    err_seq = 16'd0;
    err_kind = 2'd0;
    sat_inc = 2'd0;
  endtask

  task automatic stub_reset();
    foreach (stub_taps[k]) stub_taps[k] = 8'd0;
    foreach (stub_tpl[k]) stub_tpl[k] = 8'd0;
  endtask

  // Interrupt event from a unit, with the model following
  task automatic raise_irq(int bit_index, logic [15:0] seq = 0, logic [1:0] kind = 0);
    @(negedge clk);
    case (bit_index)
      0: rec_written = 1'b1;
      1: irq_verdict = 1'b1;
      2: begin
        dma_err  = 1'b1;
        err_seq  = seq;
        err_kind = kind;
      end
      3: irq_missed = 1'b1;
      default: block_done = 1'b1;
    endcase
    @(posedge clk);
    if (bit_index == 2 && !m_irq_status[2]) m_err_info = {kind, 1'b1, seq};
    if (bit_index == 0) m_cnt[4]++;
    m_irq_status[bit_index] = 1'b1;
    @(negedge clk);
    {rec_written, irq_verdict, dma_err, irq_missed, block_done} = 5'd0;
  endtask

  // Each register's reset value and access type
  task automatic test_reset_values();
    $display("test: reset values and access types");
    read_all();
    for (int a = 0; a < 12'h400; a += 4) begin
      access_t acc = access_of(12'(a));
      if (acc == ACC_RO || acc == ACC_NONE) check_write(12'(a), random32());
    end
    read_all();
    check_pulses();
  endtask

  task automatic test_read_write();
    $display("test: RW registers, WSTRB and read-back");
    for (int k = 0; k < 32; k++) check_write(AddrDesc0 + 12'(4 * k), random32());
    for (int k = 0; k < 16; k++) check_write(AddrMfTap0 + 12'(4 * k), random32());
    for (int k = 0; k < 8; k++) check_write(AddrFpTpl0 + 12'(4 * k), random32());
    for (int k = 0; k < 8; k++) check_write(AddrFpTpl1 + 12'(4 * k), random32());
    check_write(AddrIrqEnable, random32());
    check_write(AddrRingBaseLo, random32());
    check_write(AddrRingBaseHi, random32());
    check_write(AddrRingSize, 32'd7);
    check_write(AddrRingRd, 32'd6);
    for (int k = 0; k < 40; k++) begin
      logic [3:0] strb = 4'(random32());
      check_write(AddrDesc0 + 12'(4 * (random32() % 32)), random32(), strb);
      check_write(AddrIrqEnable, random32(), strb);
    end
    read_all();
    check_pulses();
  endtask

  task automatic test_slverr_cases();
    $display("test: SLVERR cases");

    // Full queue
    queue_count = 3'd3;
    check_write(AddrDescPush, 32'd0);
    queue_count = 3'd4;
    check_write(AddrDescPush, 32'd0);
    check_read(AddrQueue);
    check_read(AddrStatus);
    queue_count = 3'd0;

    // Tables while a set waits
    mf_pending  = 1'b1;
    check_write(AddrMfTap0 + 12'd8, 32'h55);
    check_write(AddrMfCommit, 32'd1);
    check_write(AddrMfCommit, 32'd0);
    check_write(AddrFpTpl0, 32'h11);
    check_read(AddrMfCommit);
    mf_pending = 1'b0;
    fp_pending = 1'b1;
    check_write(AddrFpTpl1 + 12'd4, 32'h66);
    check_write(AddrFpCommit, 32'd1);
    check_write(AddrMfTap0 + 12'd12, 32'h77);
    check_write(AddrMfCommit, 32'd1);
    check_read(AddrFpCommit);
    fp_pending = 1'b0;
    check_write(AddrFpCommit, 32'd1);
    mf_gen_active = 4'd3;
    mf_gen_committed = 4'd4;
    mf_building = 1'b1;
    fp_gen_active = 4'd9;
    fp_gen_committed = 4'd10;
    fp_building = 1'b1;
    check_read(AddrMfCommit);
    check_read(AddrFpCommit);

    // Key commands
    for (int k = 0; k < 4; k++)
      check_write(AddrKeyStage0 + 12'(4 * k), 32'hC0DE_0000 | random32() % 16'hFFFF);
    for (int k = 0; k < 8; k++) check_write(AddrKeyCmd, {21'd0, 3'(k), 5'd0, 3'(random32())});
    sts_busy = 1'b1;
    check_write(AddrKeyCmd, 32'h105);
    check_write(AddrKeyCmd, 32'h205);
    check_write(AddrKeyCmd, 32'h400);
    check_read(AddrKeyStatus);
    sts_busy = 1'b0;
    slot_busy = 1'b1;
    slot = 3'd5;
    check_write(AddrKeyCmd, 32'h105);
    check_write(AddrKeyCmd, 32'h104);
    check_write(AddrKeyCmd, 32'h205);
    slot_busy = 1'b0;
    check_write(AddrKeyCmd, 32'h105);
    sts_loaded = 8'hA5;
    sts_exhausted = 8'h18;
    check_read(AddrKeyStatus);
    for (int k = 0; k < 4; k++) check_read(AddrKeyStage0 + 12'(4 * k));

    // Ring settings only when idle
    for (int k = 0; k < 5; k++) begin
      queue_count = (k == 0) ? 3'd1 : 3'd0;
      armed = (k == 1);
      running = (k == 2);
      dma_busy = (k == 3);
      check_write(AddrRingBaseLo, random32());
      check_write(AddrRingBaseHi, random32());
      check_write(AddrRingSize, 32'd4 + k);
      check_write(AddrRingRd, random32() % 8);
    end
    check_write(AddrRingSize, 32'd1);
    check_write(AddrRingSize, 32'd0);
    check_write(AddrRingSize, 32'h0001_0001);
    check_write(AddrRingSize, 32'd2);
    check_write(AddrRingRd, 32'd2);
    check_write(AddrRingRd, 32'd1);
    check_write(AddrRingSize, 32'd300);
    check_write(AddrRingRd, 32'd299);
    check_write(AddrRingRd, 32'd300);
    ring_wr = 16'd123;
    check_read(AddrRingWr);
    read_all();
    check_pulses();

    // Refuse a KEY_CMD write with more than one action bit
    $display("test: KEY_CMD action bits and RING_SIZE below 2");
    for (int actions = 0; actions < 8; actions++) begin
      check_write_outcome(AddrKeyCmd, {21'd0, 3'(actions), 5'd0, 3'(random32())}, ($countones(
                          actions) > 1) ? SlvErr : Okay);
    end
    check_write_outcome(AddrKeyCmd, 32'h0000_0700, SlvErr);

    // Refuse a RING_SIZE write below 2 and keep the ring registers
    check_write_outcome(AddrRingSize, 32'd5, Okay);
    check_write_outcome(AddrRingRd, 32'd3, Okay);
    check_write_outcome(AddrRingSize, 32'd1, SlvErr);
    check_write_outcome(AddrRingSize, 32'd0, SlvErr);
    check_read(AddrRingSize);
    check_read(AddrRingRd);
    expect_equal("ring size after refused writes", ring_size, 16'd5);
    expect_equal("ring read index after refused writes", ring_rd, 16'd3);
    check_write_outcome(AddrRingSize, 32'd2, Okay);
    check_read(AddrRingSize);
    check_pulses();
  endtask

  task automatic test_interrupts();
    $display("test: W1C, enable and irq level");
    check_write(AddrIrqEnable, 32'h0);
    for (int b = 0; b < 5; b++) begin
      raise_irq(b, 16'(100 + b), 2'(b));
      check_read(AddrIrqStatus);
    end
    check_read(AddrDmaErr);
    for (int b = 0; b < 5; b++) begin
      check_write(AddrIrqEnable, 32'd1 << b);
      check_read(AddrIrqEnable);
    end
    check_write(AddrIrqStatus, 32'h1B);
    check_read(AddrIrqStatus);
    check_read(AddrDmaErr);

    // Only the first error is captured
    raise_irq(2, 16'h1234, 2'd2);
    check_read(AddrDmaErr);
    check_write(AddrIrqStatus, 32'h04);
    check_read(AddrDmaErr);
    raise_irq(2, 16'hBEEF, 2'd1);
    raise_irq(2, 16'h0042, 2'd0);
    check_read(AddrDmaErr);
    check_write(AddrIrqEnable, 32'h1F);

    // A set held across a clear wins
    @(negedge clk);
    irq_verdict = 1'b1;
    @(posedge clk);
    m_irq_status[1] = 1'b1;
    check_write(AddrIrqStatus, 32'h02);
    m_irq_status[1] = 1'b1;
    irq_verdict = 1'b0;
    check_read(AddrIrqStatus);
    check_write(AddrIrqStatus, 32'h1F);
    check_read(AddrIrqStatus);
    check_read(AddrDmaErr);

    // A one-cycle set in the very cycle the clear is applied also wins. The
    // write applies in the cycle in which the slave holds both the address
    // and the data with no response out, which closes both ready signals.
    for (int b = 0; b < 5; b++) begin
      raise_irq(b, 16'h0100 + 16'(b), 2'(b % 3));
      fork
        check_write(AddrIrqStatus, 32'd1 << b);
        begin
          @(negedge clk);
          while (awready || wready || bvalid) @(negedge clk);
          case (b)
            0: rec_written = 1'b1;
            1: irq_verdict = 1'b1;
            2: begin
              dma_err  = 1'b1;
              err_seq  = 16'h0200;
              err_kind = 2'd1;
            end
            3: irq_missed = 1'b1;
            default: block_done = 1'b1;
          endcase
          @(negedge clk);
          {rec_written, irq_verdict, dma_err, irq_missed, block_done} = 5'd0;
        end
      join
      m_irq_status[b] = 1'b1;
      if (b == 0) m_cnt[4]++;
      if (b == 2) m_err_info = {2'd1, 1'b1, 16'h0200};
      check_read(AddrIrqStatus);
      check_read(AddrDmaErr);
      check_write(AddrIrqStatus, 32'h1F);
    end
    check_read(AddrIrqStatus);
    for (int k = 0; k < 30; k++) begin
      if (chance(50)) raise_irq(random32() % 5, 16'(random32()), 2'(random32() % 3));
      else check_write(AddrIrqStatus, random32());
      if (chance(30)) check_write(AddrIrqEnable, random32());
      check_read(AddrIrqStatus);
    end
    check_read(AddrDmaErr);
  endtask

  task automatic test_counters();
    int total_sat = 0;
    $display("test: event counters");
    for (int k = 0; k < 500; k++) begin
      cnt_frames  <= chance(50);
      cnt_ignored <= chance(30);
      cnt_in_job  <= chance(20);
      cnt_missed  <= chance(10);
      rec_written <= 1'b0;
      sat_inc     <= 2'(random32() % 3);
      @(posedge clk);
      m_cnt[0] += cnt_frames;
      m_cnt[1] += cnt_ignored;
      m_cnt[2] += cnt_in_job;
      m_cnt[3] += cnt_missed;
      m_cnt[5] += sat_inc;
    end
    {cnt_frames, cnt_ignored, cnt_in_job, cnt_missed} <= 4'd0;
    sat_inc <= 2'd0;
    @(posedge clk);
    for (int a = AddrCntFrames; a <= AddrCntSat; a += 4) check_read(12'(a));

    // Carry into the upper half
    for (int k = 0; k < 70000; k++) begin
      sat_inc <= (k % 5 == 0) ? 2'd1 : 2'd2;
      cnt_frames <= 1'b1;
      @(posedge clk);
      m_cnt[5] += sat_inc;
      m_cnt[0] += 1;
    end
    sat_inc <= 2'd0;
    cnt_frames <= 1'b0;
    @(posedge clk);
    check_read(AddrCntSat);
    check_read(AddrCntFrames);
    check_read(AddrCntRecords);
  endtask

  // Back-to-back traffic with a read and a write at once
  task automatic test_concurrent();
    logic [31:0] got_data;
    logic [ 1:0] got_resp;
    logic [ 1:0] got_bresp;
    logic [31:0] old_value;
    logic [31:0] want_data;
    logic [ 1:0] want_resp;
    $display("test: simultaneous read and write, backpressure");

    // Read first when both are accepted in one cycle
    for (int k = 0; k < 20; k++) begin
      logic [11:0] addr = AddrDesc0 + 12'(4 * (random32() % 32));
      logic [31:0] value = random32();
      model_read(addr, want_data, want_resp);
      fork
        bus_write(addr, value, 4'hF, 0, got_bresp);
        bus_read(addr, got_data, got_resp);
      join
      model_write(addr, value, 4'hF, want_resp);
      expect_equal("simultaneous read sees the old value", got_data, want_data);
      check_read(addr);
    end

    // Independent channels under random backpressure
    for (int round = 0; round < 3; round++) begin
      ready_percent = (round == 0) ? 100 : (round == 1) ? 50 : 10;
      for (int k = 0; k < 60; k++) begin
        logic [11:0] waddr = AddrDesc0 + 12'(4 * (random32() % 16));
        logic [11:0] raddr = AddrDesc0 + 12'(4 * (16 + random32() % 16));
        logic [31:0] value = random32();
        logic [ 1:0] want_bresp;
        model_read(raddr, want_data, want_resp);
        fork
          bus_write(waddr, value, 4'hF, random32() % 3, got_bresp);
          bus_read(raddr, got_data, got_resp);
        join
        model_write(waddr, value, 4'hF, want_bresp);
        expect_equal("bresp", got_bresp, want_bresp);
        expect_equal("rdata under traffic", got_data, want_data);
      end
    end
    ready_percent = 70;
    read_all();
    check_pulses();
  endtask

  task automatic test_commands();
    $display("test: push, abort and commits");
    for (int k = 0; k < 5; k++) begin
      check_write(AddrDescPush, random32());
      check_write(AddrCtrl, random32());
      check_write(AddrMfCommit, random32());
      check_write(AddrFpCommit, random32());
    end
    check_pulses();
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] got_data;
    logic [ 1:0] got_resp;
    $display("test: reset in mid-traffic");
    check_write(AddrDesc0 + 12'd4, 32'hDEAD_BEEF);
    check_write(AddrIrqEnable, 32'h1F);
    raise_irq(1);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = AddrDesc0 + 12'd8;
    arvalid = 1'b1;
    araddr  = AddrDesc0 + 12'd4;
    @(negedge clk);
    rst_n = 1'b0;
    #0.1;
    checks++;
    if (awready || wready || arready || bvalid || rvalid || irq) begin
      fail("handshake or irq active in reset");
    end
    awvalid = 1'b0;
    arvalid = 1'b0;
    wvalid  = 1'b0;
    repeat (3) @(negedge clk);
    checks++;
    if (awready || wready || arready || bvalid || rvalid || irq) begin
      fail("handshake or irq active in reset");
    end
    model_reset();
    stub_reset();
    @(negedge clk);
    rst_n = 1'b1;
    skip_align = 1'b1;
    fork
      check_read(AddrDesc0 + 12'd4);
      check_write(AddrDesc0 + 12'd8, 32'h600D_F00D);
      #0.1 skip_align = 1'b0;
    join
    read_all();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'h1234_5678 ^ seed;
    if (rng == 0) rng = 1;
    errors = 0;
    checks = 0;
    cycle = 0;
    ready_percent = 70;
    idle_inputs();
    model_reset();
    stub_reset();
    // Give the asynchronous reset a falling edge from any initial state
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("test: access in the first cycle after reset");
    skip_align = 1'b1;
    fork
      check_read(AddrId);
      check_write(AddrIrqEnable, 32'h3);
      #0.1 skip_align = 1'b0;
    join
    check_read(AddrIrqEnable);
    test_reset_values();
    test_read_write();
    test_commands();
    test_slverr_cases();
    test_interrupts();
    test_counters();
    test_concurrent();
    test_reset_mid_traffic();
    check_pulses();
    if (!reset_seen) fail("reset never seen at a clock edge, so irq was never compared");
    $display("mrm_regs_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
