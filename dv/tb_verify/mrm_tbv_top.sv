// Verify build top-level testbench

`timescale 1ns / 1ps

module mrm_tbv_top;
  import mrm_tb_pkg::*;
  import mrm_tbv_pkg::*;

  logic clk = 1'b0;
  always #1.0015 clk = ~clk;

  mrm_tb_if tb (.clk(clk));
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

  // Time base: cycle 0 follows the second rising edge after rst_n rises
  logic [1:0] release_count;
  always @(posedge clk or negedge tb.rst_n) begin
    if (!tb.rst_n) begin
      release_count <= 2'd0;
      tb.run <= 1'b0;
      tb.cycle <= 0;
    end else if (!tb.run) begin
      release_count <= release_count + 2'd1;
      if (release_count == 2'd1) tb.run <= 1'b1;
    end else begin
      tb.cycle <= tb.cycle + 1;
    end
  end

  AdcDriver unused_adc;
  StreamDriver stream;
  LiteHost host;
  MemSlave memory;
  Scoreboard board;
  string dir;
  longint max_cycles;
  longint total_cycles = 0;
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
  end

  // Drive shortly after the falling edge
  always @(negedge clk) begin
    #0.2;
    if (stream != null) stream.drive();
    if (memory != null) memory.drive();
  end

  // Watchdog
  always @(posedge clk) begin
    if (total_cycles > max_cycles) begin
      $display("ERROR: watchdog expired after %0d cycles", total_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic apply_reset(int cycles);
    @(negedge clk);
    tb.rst_n = 1'b0;
    stream.abandon();
    host.idle();
    memory.mem.delete();
    memory.done.delete();
    repeat (cycles) @(negedge clk);
    tb.rst_n = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (!tb.run || tb.cycle != 0) Log::error("testbench time base out of step after reset");
    $display("[%0d] reset released", tb.cycle);
  endtask

  task automatic poll(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, longint timeout);
    bit [31:0] data;
    bit [1:0] resp;
    longint start;
    start = tb.cycle;
    forever begin
      host.read(addr, data, resp);
      if ((data & mask) == value) break;
      if (tb.cycle - start > timeout) begin
        Log::error($sformatf(
                   "poll of %h for %h under mask %h timed out (last %h)", addr, value, mask, data));
        break;
      end
      repeat (8) @(negedge clk);
    end
  endtask

  task automatic wait_written(longint unsigned addr, longint timeout);
    longint start;
    start = tb.cycle;
    while (!memory.done.exists(
        addr
    )) begin
      @(negedge clk);
      if (tb.cycle - start > timeout) begin
        Log::error($sformatf("no write response for %h", addr));
        break;
      end
    end
  endtask

  // Program interpreter
  initial begin
    int fd, n, lines;
    string line, op, name;
    bit [31:0] a, b, c;
    longint d;
    bit [31:0] data;
    bit [1:0] resp;

    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4000000;
    unused_adc = new(tb, dir);
    stream = new(tb, st, dir);
    host = new(tb);
    memory = new(tb);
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
        "W": begin
          bit [31:0] strobe;
          n = $sscanf(line, "W %h %h %d %h", a, b, c, strobe);
          if (n < 4) strobe = 32'hF;
          host.write(a[11:0], b, strobe[3:0], resp);
          if (resp != c[1:0])
            Log::error($sformatf("line %0d: write %h resp %0d, expected %0d", lines, a, resp, c));
        end
        "R": begin
          bit [31:0] mask;
          bit [31:0] want_resp;
          n = $sscanf(line, "R %h %h %h %d", a, b, mask, want_resp);
          host.read(a[11:0], data, resp);
          if ((data & mask) != b || resp != want_resp[1:0])
            Log::error($sformatf(
                       "line %0d: read %h gave %h resp %0d, expected %h resp %0d",
                       lines,
                       a,
                       data & mask,
                       resp,
                       b,
                       want_resp
                       ));
        end
        "P": begin
          n = $sscanf(line, "P %h %h %h %d", a, b, c, d);
          poll(a[11:0], b, c, d);
        end
        "D": begin
          n = $sscanf(line, "D %d", d);
          repeat (int'(d)) @(negedge clk);
        end
        "G": begin
          longint start;
          n = $sscanf(line, "G %h %h %d", a, b, d);
          start = tb.cycle;
          forever begin
            host.read(a[11:0], data, resp);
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
          stream.enqueue(name);
        end
        "E": begin
          longint start;
          n = $sscanf(line, "E %d", d);
          start = tb.cycle;
          while (!stream.idle()) begin
            @(negedge clk);
            if (tb.cycle - start > d) begin
              Log::error($sformatf("line %0d: stream not drained", lines));
              break;
            end
          end
        end
        "U": begin
          n = $sscanf(line, "U %d", d);
          stream.low_cycles = int'(d);
          repeat (int'(d)) @(negedge clk);
        end
        "L": begin
          n = $sscanf(line, "L %d", latency_limit);
          stream.span_end_seen = 0;
          latency_armed = 1;
        end
        "N": begin
          bit [63:0] addr;
          n = $sscanf(line, "N %h %d", addr, d);
          for (longint k = 0; k < d; k++)
          if (memory.mem.exists(addr + 8 * k))
            Log::error($sformatf("line %0d: %h written, expected untouched", lines, addr + 8 * k));
        end
        "B": begin
          bit [63:0] lo, hi;
          n = $sscanf(
              line,
              "B %d %d %d %h %h",
              memory.aw_ready_pct,
              memory.w_ready_pct,
              memory.b_delay_max,
              lo,
              hi
          );
          memory.err_lo = lo;
          memory.err_hi = hi;
        end
        "K": begin
          longint target;
          n = $sscanf(line, "K %d", d);
          target = memory.w_beats + d;
          while (memory.w_beats < target) @(negedge clk);
        end
        "T": begin
          bit [63:0] addr;
          n = $sscanf(line, "T %h %d", addr, d);
          wait_written(addr, d);
        end
        "X": begin
          n = $sscanf(line, "X %d", d);
          apply_reset(int'(d));
        end
        "C": begin
          n = $sscanf(line, "C %s", name);
          board.check(name);
        end
        "Z": break;
        default: Log::error($sformatf("line %0d: unknown command %s", lines, line));
      endcase
    end
    $fclose(fd);
    if (latency_armed != 0) Log::error("a verdict latency measurement never completed");
    if (latency_worst >= 0)
      $display("worst verdict latency %0d cycles over %0d jobs", latency_worst, latency_count);
    if (stream.span_beats > 0)
      $display("%0d span beats at full rate, %0d stalled", stream.span_beats, stream.stalls);
    $display("%0d beats accepted, %0d words compared, %0d mismatched, %0d errors", stream.accepted,
             board.compared, board.mismatched, Log::errors);
    if (Log::errors == 0 && board.compared > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
