// Inline build top-level testbench

`timescale 1ns / 1ps

module mrm_tb_top;
  import mrm_tb_pkg::*;

  `include "mrm_tb_common.svh"

  mrm_inline dut (
      .clk            (clk),
      .rst_n          (tb.rst_n),
      .s_axil_awvalid (tb.s_axil_awvalid),
      .s_axil_awready (tb.s_axil_awready),
      .s_axil_awaddr  (tb.s_axil_awaddr),
      .s_axil_awprot  (tb.s_axil_awprot),
      .s_axil_wvalid  (tb.s_axil_wvalid),
      .s_axil_wready  (tb.s_axil_wready),
      .s_axil_wdata   (tb.s_axil_wdata),
      .s_axil_wstrb   (tb.s_axil_wstrb),
      .s_axil_bvalid  (tb.s_axil_bvalid),
      .s_axil_bready  (tb.s_axil_bready),
      .s_axil_bresp   (tb.s_axil_bresp),
      .s_axil_arvalid (tb.s_axil_arvalid),
      .s_axil_arready (tb.s_axil_arready),
      .s_axil_araddr  (tb.s_axil_araddr),
      .s_axil_arprot  (tb.s_axil_arprot),
      .s_axil_rvalid  (tb.s_axil_rvalid),
      .s_axil_rready  (tb.s_axil_rready),
      .s_axil_rdata   (tb.s_axil_rdata),
      .s_axil_rresp   (tb.s_axil_rresp),
      .m_axi_awvalid  (tb.m_axi_awvalid),
      .m_axi_awready  (tb.m_axi_awready),
      .m_axi_awid     (tb.m_axi_awid),
      .m_axi_awaddr   (tb.m_axi_awaddr),
      .m_axi_awlen    (tb.m_axi_awlen),
      .m_axi_awsize   (tb.m_axi_awsize),
      .m_axi_awburst  (tb.m_axi_awburst),
      .m_axi_awlock   (tb.m_axi_awlock),
      .m_axi_awcache  (tb.m_axi_awcache),
      .m_axi_awprot   (tb.m_axi_awprot),
      .m_axi_wvalid   (tb.m_axi_wvalid),
      .m_axi_wready   (tb.m_axi_wready),
      .m_axi_wdata    (tb.m_axi_wdata),
      .m_axi_wstrb    (tb.m_axi_wstrb),
      .m_axi_wlast    (tb.m_axi_wlast),
      .m_axi_bvalid   (tb.m_axi_bvalid),
      .m_axi_bready   (tb.m_axi_bready),
      .m_axi_bid      (tb.m_axi_bid),
      .m_axi_bresp    (tb.m_axi_bresp),
      .irq            (tb.irq),
      .adc_valid      (tb.adc_valid),
      .adc_frame_start(tb.adc_frame_start),
      .adc_i0         (tb.adc_i0),
      .adc_q0         (tb.adc_q0),
      .adc_i1         (tb.adc_i1),
      .adc_q1         (tb.adc_q1)
  );

  AdcDriver adc;
  int latency_armed = 0;
  int latency_frame;
  int latency_count = 0;
  longint latency_from;
  longint latency_worst = -1;

  // From random initial state rst_n can start low with no falling edge, so
  // the block's flops keep random values until the first rising edge. Check
  // the reset outputs only after one rising edge has seen rst_n low.
  logic reset_seen = 1'b0;

  // Per-cycle agents
  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (tb.rst_n === 1'b0) reset_seen <= 1'b1;
    if (memory != null) memory.sample();
    if (!tb.run && tb.rst_n !== 1'bx && reset_seen) begin
      if (tb.s_axil_awready || tb.s_axil_wready || tb.s_axil_arready || tb.s_axil_bvalid ||
          tb.s_axil_rvalid || tb.m_axi_awvalid || tb.m_axi_wvalid || tb.m_axi_bready || tb.irq)
        Log::error($sformatf(
                   "port active in reset: aw %b w %b ar %b b %b r %b maw %b mw %b mb %b irq %b",
                   tb.s_axil_awready,
                   tb.s_axil_wready,
                   tb.s_axil_arready,
                   tb.s_axil_bvalid,
                   tb.s_axil_rvalid,
                   tb.m_axi_awvalid,
                   tb.m_axi_wvalid,
                   tb.m_axi_bready,
                   tb.irq
                   ));
    end

    // Check that the register port refuses transfers in cycle 0
    if (reset_seen && tb.run && tb.cycle == 0 &&
        (tb.s_axil_awready || tb.s_axil_wready || tb.s_axil_arready))
      Log::error($sformatf(
                 "ready in cycle 0 after reset: aw %b w %b ar %b",
                 tb.s_axil_awready,
                 tb.s_axil_wready,
                 tb.s_axil_arready
                 ));
    if (latency_armed != 0 && tb.run && tb.irq) begin
      longint latency;
      latency = tb.cycle - latency_from;
      $display("[%0d] verdict latency %0d cycles from the last pulse of frame %0d (limit %0d)",
               tb.cycle, latency, latency_frame, LATENCY_LIMIT);
      if (latency < 0) Log::error("irq was already high before the last pulse");
      if (latency > longint'(LATENCY_LIMIT)) Log::error($sformatf("verdict latency %0d", latency));
      if (latency > latency_worst) latency_worst = latency;
      latency_count++;
      latency_armed = 0;
    end

    // Stop at once when the verdict is overdue
    if (latency_armed != 0 && tb.run && !tb.irq && tb.cycle > latency_from &&
        tb.cycle - latency_from > longint'(LATENCY_LIMIT)) begin
      $display("ERROR: no verdict %0d cycles after the last pulse of frame %0d",
               tb.cycle - latency_from, latency_frame);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Drive shortly after the falling edge, so a command issued at that edge
  // takes effect in the same cycle.
  always @(negedge clk) begin
    #0.2;
    if (adc != null) adc.drive();
    if (memory != null) memory.drive();
  end

  function automatic void abandon_samples();
    adc.abandon();
  endfunction

  // Job coverage, over the configurations that reached a verdict
  covergroup inline_job_cg with function sample (
      bit [1:0] spacing,
      bit [1:0] segments,
      int window,
      bit place,
      int drift,
      int gap,
      bit [7:0] status,
      bit [9:0] reason
  );
    cp_spacing: coverpoint spacing iff (status == ST_OK || status == ST_NO_PATH) {
      bins chips4 = {0}; bins chips8 = {1}; bins chips16 = {2};
    }
    cp_segments: coverpoint segments iff (status == ST_OK || status == ST_NO_PATH) {
      bins count[] = {[0 : 3]};
    }
    cp_window: coverpoint window iff (status == ST_OK || status == ST_NO_PATH) {
      bins lags[] = {256, 384, 512, 640, 768, 896, 1024};
    }
    cp_place: coverpoint place iff (status == ST_OK || status == ST_NO_PATH) {
      bins register = {0}; bins segment1 = {1};
    }
    cp_drift: coverpoint drift iff (status == ST_OK || status == ST_NO_PATH) {
      bins negative_limit = {-DRIFT_LIMIT};
      bins negative = {[-DRIFT_LIMIT + 1 : -1]};
      bins zero = {0};
      bins positive = {[1 : DRIFT_LIMIT - 1]};
      bins positive_limit = {DRIFT_LIMIT};
    }
    cp_gap: coverpoint gap iff (status == ST_OK || status == ST_NO_PATH) {
      bins zero = {GAP_ZERO}; bins short = {GAP_SHORT}; bins long = {GAP_LONG};
    }
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins invalid = {ST_INVALID};
      bins key = {ST_KEY};
      bins zeroized = {ST_ZEROIZED};
      bins sample_gap = {ST_SAMPLE_GAP};
      bins overrun = {ST_OVERRUN};
      bins no_path = {ST_NO_PATH};
      bins aborted = {ST_ABORTED};
    }
    cp_coherence: coverpoint reason[0] {bins set = {1};}
    cp_phase: coverpoint reason[1] {bins set = {1};}
    cp_dispersion: coverpoint reason[2] {bins set = {1};}
    cp_early: coverpoint reason[3] {bins set = {1};}
    cp_over_energy: coverpoint reason[4] {bins set = {1};}
    cp_outside: coverpoint reason[5] {bins set = {1};}
    cp_no_path: coverpoint reason[6] {bins set = {1};}
    cp_span: coverpoint reason[7] {bins set = {1};}
    cp_pre: coverpoint reason[8] {bins set = {1};}
    cp_weak: coverpoint reason[9] {bins set = {1};}
    x_spacing_window: cross cp_spacing, cp_window;
    x_segments_place: cross cp_segments, cp_place;
    x_drift_gap: cross cp_drift, cp_gap;
  endgroup

  inline_job_cg job_cover = new();

  function automatic void cover_job(JobDesc desc, bit [7:0] status, bit [9:0] reason);
    job_cover.sample(desc[0][1:0], desc[0][3:2], int'(desc[1][10:0]), desc[0][7],
                     int'(signed'(desc[6])), gap_class(desc), status, reason);
  endfunction

  // Program interpreter
  initial begin
    int fd, n, lines;
    string line, op, name;
    bit [31:0] a;
    longint d;
    bit known;
    bit ended;

    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4000000;
    adc = new(tb, dir);
    host = new(tb);
    memory = new(tb);
    board = new(memory, adc, dir);
    host.idle();
    tb.rst_n = 1'b0;
    tb.adc_valid = 1'b0;
    tb.adc_frame_start = 1'b0;
    repeat (4) @(negedge clk);
    apply_reset(4);

    fd = $fopen({dir, "/prog.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s/prog.txt", dir);
      $display("TEST FAILED");
      $finish;
    end
    lines = 0;
    ended = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      lines++;
      if (line.len() < 1 || line[0] == "#" || line[0] == "\n") begin
        if (line.len() > 2 && line[0] == "#")
          $write("[%0d] %s", tb.cycle, line.substr(2, line.len() - 1));
        continue;
      end
      op = line.substr(0, 0);
      case (op)
        "F": begin
          string mode;
          n = $sscanf(line, "F %s %d %s", mode, d, name);
          need_fields(n, 3, lines, line);
          while (adc.active) @(negedge clk);
          if (mode == "R") d = tb.cycle + d;
          else if (mode == "P") d = push_cycle + d;
          adc.schedule(name, d);
          values["edge"] = d;
        end
        "L": begin
          int frame;
          longint sample;
          n = $sscanf(line, "L %d %d %d", frame, sample, d);
          need_fields(n, 3, lines, line);
          if (latency_armed != 0)
            Log::error($sformatf("line %0d: frame %0d has no verdict yet", lines, latency_frame));
          if (d != longint'(LATENCY_LIMIT))
            Log::error($sformatf("line %0d: latency limit %0d, not %0d", lines, d, LATENCY_LIMIT));
          if (frame < 0 || frame >= adc.frame_cycle.size()) begin
            Log::error($sformatf("line %0d: frame %0d never started", lines, frame));
            continue;
          end
          latency_from  = adc.frame_cycle[frame] + sample / 2;
          latency_frame = frame;
          latency_armed = 1;
        end
        "I": begin
          n = $sscanf(line, "I %d", a);
          need_fields(n, 1, lines, line);
          if (tb.irq !== a[0])
            Log::error($sformatf("line %0d: irq is %b, expected %0d", lines, tb.irq, a[0]));
        end
        "N": begin
          bit [63:0] addr;
          n = $sscanf(line, "N %h", addr);
          need_fields(n, 1, lines, line);
          memory.done.delete(addr);
        end
        "Z": begin
          ended = 1;
          break;
        end
        default: begin
          run_common(line, lines, known);
          if (!known) Log::error($sformatf("line %0d: unknown command %s", lines, line));
        end
      endcase
    end
    $fclose(fd);

    // Fail a program cut short before its end line
    if (!ended) Log::error($sformatf("the program ends after line %0d with no Z line", lines));
    board.check_unexpected();
    memory.check_closed();
    if (latency_armed != 0) Log::error($sformatf("frame %0d ended with no verdict", latency_frame));
    if (latency_worst >= 0)
      $display("worst verdict latency %0d cycles over %0d frames", latency_worst, latency_count);
    if (value_checks > 0)
      $display("%0d value checks, %0d failed", value_checks, value_misses);
    $display("%0d words compared, %0d mismatched, %0d errors", board.compared, board.mismatched,
             Log::errors);
    if (Log::errors == 0 && board.compared > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
