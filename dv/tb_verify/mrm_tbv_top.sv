// Verify build top-level testbench

`timescale 1ns / 1ps

module mrm_tbv_top;
  import mrm_tb_pkg::*;
  import mrm_tbv_pkg::*;

  `include "mrm_tb_common.svh"

  mrm_tbv_stream_if st (.clk(clk));

  mrm_verify dut (
      .clk           (clk),
      .rst_n         (tb.rst_n),
      .s_axil_awvalid(tb.s_axil_awvalid),
      .s_axil_awready(tb.s_axil_awready),
      .s_axil_awaddr (tb.s_axil_awaddr),
      .s_axil_awprot (tb.s_axil_awprot),
      .s_axil_wvalid (tb.s_axil_wvalid),
      .s_axil_wready (tb.s_axil_wready),
      .s_axil_wdata  (tb.s_axil_wdata),
      .s_axil_wstrb  (tb.s_axil_wstrb),
      .s_axil_bvalid (tb.s_axil_bvalid),
      .s_axil_bready (tb.s_axil_bready),
      .s_axil_bresp  (tb.s_axil_bresp),
      .s_axil_arvalid(tb.s_axil_arvalid),
      .s_axil_arready(tb.s_axil_arready),
      .s_axil_araddr (tb.s_axil_araddr),
      .s_axil_arprot (tb.s_axil_arprot),
      .s_axil_rvalid (tb.s_axil_rvalid),
      .s_axil_rready (tb.s_axil_rready),
      .s_axil_rdata  (tb.s_axil_rdata),
      .s_axil_rresp  (tb.s_axil_rresp),
      .m_axi_awvalid (tb.m_axi_awvalid),
      .m_axi_awready (tb.m_axi_awready),
      .m_axi_awid    (tb.m_axi_awid),
      .m_axi_awaddr  (tb.m_axi_awaddr),
      .m_axi_awlen   (tb.m_axi_awlen),
      .m_axi_awsize  (tb.m_axi_awsize),
      .m_axi_awburst (tb.m_axi_awburst),
      .m_axi_awlock  (tb.m_axi_awlock),
      .m_axi_awcache (tb.m_axi_awcache),
      .m_axi_awprot  (tb.m_axi_awprot),
      .m_axi_wvalid  (tb.m_axi_wvalid),
      .m_axi_wready  (tb.m_axi_wready),
      .m_axi_wdata   (tb.m_axi_wdata),
      .m_axi_wstrb   (tb.m_axi_wstrb),
      .m_axi_wlast   (tb.m_axi_wlast),
      .m_axi_bvalid  (tb.m_axi_bvalid),
      .m_axi_bready  (tb.m_axi_bready),
      .m_axi_bid     (tb.m_axi_bid),
      .m_axi_bresp   (tb.m_axi_bresp),
      .irq           (tb.irq),
      .s_axis_tvalid (st.s_axis_tvalid),
      .s_axis_tready (st.s_axis_tready),
      .s_axis_tdata  (st.s_axis_tdata),
      .s_axis_tuser  (st.s_axis_tuser),
      .s_axis_tlast  (st.s_axis_tlast)
  );

  AdcDriver unused_adc;
  StreamDriver stream;
  RingStallCheck ring_check;
  int latency_armed = 0;
  int latency_limit;
  longint latency_worst = -1;
  int latency_count = 0;

  // Skip the reset port check at the first edge after time 0. A flop whose
  // asynchronous reset input starts low from random state sees no falling edge,
  // so in simulation it keeps its random value until that clock edge.
  bit reset_seen = 1'b0;

  // Per-cycle agents and checks
  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (ring_check != null) ring_check.sample();
    if (memory != null) memory.sample();
    if (stream != null) stream.sample();
    if (!tb.run && tb.rst_n === 1'b0 && !reset_seen) reset_seen = 1'b1;
    else if (!tb.run && tb.rst_n !== 1'bx) begin
      if (tb.s_axil_awready || tb.s_axil_wready || tb.s_axil_arready || tb.s_axil_bvalid ||
          tb.s_axil_rvalid || tb.m_axi_awvalid || tb.m_axi_wvalid || tb.m_axi_bready || tb.irq ||
          st.s_axis_tready)
        Log::error($sformatf(
                   "port active in reset: aw %b w %b ar %b b %b r %b maw %b mw %b mb %b irq %b tready %b",
                   tb.s_axil_awready,
                   tb.s_axil_wready,
                   tb.s_axil_arready,
                   tb.s_axil_bvalid,
                   tb.s_axil_rvalid,
                   tb.m_axi_awvalid,
                   tb.m_axi_wvalid,
                   tb.m_axi_bready,
                   tb.irq,
                   st.s_axis_tready
                   ));
    end

    // Check that no port accepts a transfer in cycle 0
    if (reset_seen && tb.run && tb.cycle == 0 &&
        (tb.s_axil_awready || tb.s_axil_wready || tb.s_axil_arready || st.s_axis_tready))
      Log::error($sformatf(
                 "ready in cycle 0 after reset: aw %b w %b ar %b tready %b",
                 tb.s_axil_awready,
                 tb.s_axil_wready,
                 tb.s_axil_arready,
                 st.s_axis_tready
                 ));
    if (latency_armed != 0 && tb.run && tb.irq) begin
      longint latency;
      if (!stream.span_end_seen) begin
        Log::error("irq high before the last sample of the span was accepted");
      end else begin
        latency = tb.cycle - stream.span_end_cycle;
        $display("[%0d] verdict latency %0d cycles from the last sample of the span (limit %0d)",
                 tb.cycle, latency, latency_limit);
        if (latency > longint'(latency_limit))
          Log::error($sformatf("verdict latency %0d above %0d", latency, latency_limit));
        if (latency > latency_worst) latency_worst = latency;
        latency_count++;
      end
      latency_armed = 0;
    end

    // Stop at once when the verdict is overdue
    if (latency_armed != 0 && tb.run && !tb.irq && stream.span_end_seen &&
        tb.cycle - stream.span_end_cycle > longint'(latency_limit)) begin
      $display("ERROR: no verdict %0d cycles after the last sample of the span",
               tb.cycle - stream.span_end_cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Drive shortly after the falling edge
  always @(negedge clk) begin
    #0.2;
    if (stream != null) stream.drive();
    if (memory != null) memory.drive();
  end

  function automatic void abandon_samples();
    stream.abandon();
  endfunction

  // Job coverage, over the configurations that reached a verdict. PLACE is
  // invalid in this build, and NO_PATH is never produced.
  covergroup verify_job_cg with function sample (
      bit [1:0] spacing,
      bit [1:0] segments,
      int window,
      int drift,
      int gap,
      bit [7:0] status,
      bit [9:0] reason
  );
    cp_spacing: coverpoint spacing iff (status == ST_OK) {
      bins chips4 = {0}; bins chips8 = {1}; bins chips16 = {2};
    }
    cp_segments: coverpoint segments iff (status == ST_OK) {bins count[] = {[0 : 3]};}
    cp_window: coverpoint window iff (status == ST_OK) {
      bins lags[] = {256, 384, 512, 640, 768, 896, 1024};
    }
    cp_drift: coverpoint drift iff (status == ST_OK) {
      bins negative_limit = {-DRIFT_LIMIT};
      bins negative = {[-DRIFT_LIMIT + 1 : -1]};
      bins zero = {0};
      bins positive = {[1 : DRIFT_LIMIT - 1]};
      bins positive_limit = {DRIFT_LIMIT};
    }
    cp_gap: coverpoint gap iff (status == ST_OK) {
      bins zero = {GAP_ZERO}; bins short = {GAP_SHORT}; bins long = {GAP_LONG};
    }
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins invalid = {ST_INVALID};
      bins key = {ST_KEY};
      bins zeroized = {ST_ZEROIZED};
      bins sample_gap = {ST_SAMPLE_GAP};
      bins overrun = {ST_OVERRUN};
      bins aborted = {ST_ABORTED};
    }
    cp_coherence: coverpoint reason[0] {bins set = {1};}
    cp_phase: coverpoint reason[1] {bins set = {1};}
    cp_dispersion: coverpoint reason[2] {bins set = {1};}
    cp_early: coverpoint reason[3] {bins set = {1};}
    cp_over_energy: coverpoint reason[4] {bins set = {1};}
    cp_outside: coverpoint reason[5] {bins set = {1};}
    cp_span: coverpoint reason[7] {bins set = {1};}
    cp_pre: coverpoint reason[8] {bins set = {1};}
    cp_weak: coverpoint reason[9] {bins set = {1};}
    x_spacing_window: cross cp_spacing, cp_window;
    x_drift_gap: cross cp_drift, cp_gap;
  endgroup

  verify_job_cg job_cover = new();

  function automatic void cover_job(JobDesc desc, bit [7:0] status, bit [9:0] reason);
    job_cover.sample(desc[0][1:0], desc[0][3:2], int'(desc[1][10:0]), int'(signed'(desc[6])),
                     gap_class(desc), status, reason);
  endfunction

  // Program interpreter
  initial begin
    int fd, n, lines;
    string line, op, name;
    bit [31:0] a, b;
    longint d;
    bit [31:0] data;
    bit [1:0] resp;
    bit known;
    bit ended;

    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4000000;
    unused_adc = new(tb, dir);
    stream = new(tb, st, dir);
    host = new(tb);
    memory = new(tb);
    ring_check = new(tb, st, memory);
    board = new(memory, unused_adc, dir);
    host.idle();

    // Give rst_n a falling edge before the first clock edge, so the reset
    // synchronizers clear from random initial state as the async reset would
    tb.rst_n = 1'b1;
    #0.5;
    tb.rst_n = 1'b0;
    st.s_axis_tvalid = 1'b0;
    st.s_axis_tdata = 64'd0;
    st.s_axis_tuser = 1'b0;
    st.s_axis_tlast = 1'b0;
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
        "G": begin
          longint start;
          n = $sscanf(line, "G %h %h %d", a, b, d);
          need_fields(n, 3, lines, line);
          start = tb.cycle;
          forever begin
            host.read(a[11:0], data, resp);
            if (resp != 2'b00)
              Log::error($sformatf("line %0d: read of %h gave resp %0d", lines, a, resp));
            if (data >= b) break;
            if (tb.cycle - start > d) begin
              Log::error($sformatf("line %0d: %h stayed at %0d, below %0d", lines, a, data, b));
              break;
            end
            repeat (8) @(negedge clk);
          end
          if (data > b)
            $display("[%0d] %h reached %0d while waiting for %0d", tb.cycle, a, data, b);
        end
        "S": begin
          n = $sscanf(line, "S %s", name);
          need_fields(n, 1, lines, line);
          stream.enqueue(name);
        end
        "E": begin
          longint start;
          n = $sscanf(line, "E %d", d);
          need_fields(n, 1, lines, line);
          start = tb.cycle;
          while (!stream.idle()) begin
            @(negedge clk);
            if (tb.cycle - start > d) begin
              Log::error($sformatf("line %0d: stream not drained", lines));
              break;
            end
          end
        end
        "J": begin
          longint start;
          n = $sscanf(line, "J %s %d", name, d);
          need_fields(n, 2, lines, line);
          start = tb.cycle;
          while (stream.bind_offer < 0 && tb.cycle - start <= d) @(negedge clk);
          if (stream.bind_offer < 0) begin
            Log::error($sformatf("line %0d: no beat holding EARLIEST loaded", lines));
          end else begin
            values[name] = stream.bind_offer;
            stream.bind_offer = -1;
            $display("[%0d] beat holding EARLIEST offered from cycle %0d", tb.cycle, values[name]);
          end
        end
        "U": begin
          n = $sscanf(line, "U %d", d);
          need_fields(n, 1, lines, line);
          stream.low_cycles = int'(d);
          repeat (int'(d)) @(negedge clk);
        end
        "L": begin
          n = $sscanf(line, "L %d", latency_limit);
          need_fields(n, 1, lines, line);
          if (latency_limit > LATENCY_LIMIT)
            Log::error($sformatf(
                       "line %0d: latency limit %0d above %0d", lines, latency_limit, LATENCY_LIMIT
                       ));
          stream.span_end_seen = 0;
          latency_armed = 1;
        end
        "N": begin
          bit [63:0] addr;
          n = $sscanf(line, "N %h %d", addr, d);
          need_fields(n, 2, lines, line);
          for (longint k = 0; k < d; k++)
          if (memory.mem.exists(addr + 8 * k))
            Log::error($sformatf("line %0d: %h written, expected untouched", lines, addr + 8 * k));
        end
        "F": begin
          string kind, first, second, third;
          bit [63:0] addr;
          n = $sscanf(line, "F %s %s", name, kind);
          need_fields(n, 2, lines, line);

          // Keep a cycle: now, the last address handshake or write response
          // at a memory address, or the sum of two terms less a third
          if (kind == "now") begin
            values[name] = tb.cycle;
          end else if (kind == "aw" || kind == "b") begin
            n = $sscanf(line, "F %s %s %h", name, kind, addr);
            need_fields(n, 3, lines, line);
            if (kind == "aw" && memory.last_aw.exists(addr))
              values[name] = memory.last_aw[addr];
            else if (kind == "b" && memory.last_b.exists(addr))
              values[name] = memory.last_b[addr];
            else begin
              Log::error($sformatf("line %0d: no %s handshake at %h", lines, kind, addr));
              values[name] = 0;
            end
          end else if (kind == "sum") begin
            n = $sscanf(line, "F %s %s %s %s %s", name, kind, first, second, third);
            need_fields(n, 5, lines, line);
            values[name] = term(first, lines) + term(second, lines) - term(third, lines);
          end else begin
            Log::error($sformatf("line %0d: unknown kind %s", lines, kind));
          end
          $display("[%0d] %s = %0d", tb.cycle, name, values[name]);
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
    if (latency_armed != 0) Log::error("a verdict latency measurement never completed");
    if (latency_worst >= 0)
      $display("worst verdict latency %0d cycles over %0d jobs", latency_worst, latency_count);
    if (ring_check.blocked_cycles > 0)
      $display("%0d cycles with the ring full for the next record", ring_check.blocked_cycles);
    if (stream.span_beats > 0)
      $display("%0d span beats at full rate, %0d stalled", stream.span_beats, stream.stalls);
    if (value_checks > 0)
      $display("%0d value checks, %0d failed", value_checks, value_misses);
    $display("%0d beats accepted, %0d words compared, %0d mismatched, %0d errors", stream.accepted,
             board.compared, board.mismatched, Log::errors);
    if (Log::errors == 0 && board.compared > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
