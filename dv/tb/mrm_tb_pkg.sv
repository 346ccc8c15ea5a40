// Top-level testbench classes

package mrm_tb_pkg;

  localparam int LATENCY_LIMIT = 2048;

  // Register offsets, descriptor and record fields
  localparam bit [11:0] A_DESC_PUSH = 12'h040;
  localparam bit [11:0] A_DESC0 = 12'h080;
  localparam bit [11:0] A_RING_BASE_LO = 12'h100;
  localparam bit [11:0] A_RING_BASE_HI = 12'h104;
  localparam bit [11:0] A_RING_SIZE = 12'h108;
  localparam bit [11:0] A_RING_RD = 12'h110;
  localparam int DESC_WORDS = 32;
  localparam int RING_SIZE_RESET = 2;
  localparam bit [63:0] RECORD_KEY_MASK = 64'h0000_03FF_00FF_FFFF;
  localparam int DRIFT_LIMIT = 42950;

  // Status codes
  localparam bit [7:0] ST_OK = 8'd0;
  localparam bit [7:0] ST_INVALID = 8'd1;
  localparam bit [7:0] ST_KEY = 8'd2;
  localparam bit [7:0] ST_ZEROIZED = 8'd3;
  localparam bit [7:0] ST_SAMPLE_GAP = 8'd4;
  localparam bit [7:0] ST_OVERRUN = 8'd5;
  localparam bit [7:0] ST_NO_PATH = 8'd6;
  localparam bit [7:0] ST_ABORTED = 8'd7;

  // Gap classes. A long gap lasts at least the largest window of 1,024 lags
  // (512 chips), so the previous segment's correlator work can drain in it.
  localparam int GAP_NONE = 0;
  localparam int GAP_ZERO = 1;
  localparam int GAP_SHORT = 2;
  localparam int GAP_LONG = 3;
  localparam int GAP_LONG_CHIPS = 512;

  typedef bit [31:0] JobDesc[DESC_WORDS];

  // Class of the longest gap between used segments
  function automatic int gap_class(JobDesc desc);
    int gaps[3];
    int longest;
    gaps[0] = int'(desc[4][15:0]);
    gaps[1] = int'(desc[4][31:16]);
    gaps[2] = int'(desc[5][15:0]);
    if (desc[0][3:2] == 2'd0) return GAP_NONE;
    longest = 0;
    for (int k = 0; k < int'(desc[0][3:2]); k++) if (gaps[k] > longest) longest = gaps[k];
    if (longest == 0) return GAP_ZERO;
    return longest >= GAP_LONG_CHIPS ? GAP_LONG : GAP_SHORT;
  endfunction

  // Shared error count and reporting
  class Log;
    static int errors = 0;
    static int max_report = 40;

    static function void error(string text);
      errors++;
      if (errors <= max_report) $display("ERROR: %s", text);
    endfunction
  endclass

  // Next line of a vector file that is not blank, or an empty string at the end
  function automatic bit next_line(int fd, output string line);
    line = "";
    while ($fgets(
        line, fd
    ) != 0) begin
      while (line.len() != 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r"))
      line = line.substr(0, line.len() - 2);
      if (line.len() != 0) return 1;
    end
    line = "";
    return 0;
  endfunction

  // ADC replay
  class AdcDriver;
    virtual mrm_tb_if vif;
    string dir;
    bit active;
    int fd;
    longint start_cycle;
    longint frame_cycle[$];
    int frames_done;

    function new(virtual mrm_tb_if vif, string dir);
      this.vif = vif;
      this.dir = dir;
      active = 0;
      frames_done = 0;
    endfunction

    // Open a replay file to start at an absolute cycle
    function void schedule(string name, longint at);
      if (active) Log::error($sformatf("frame %s scheduled while a replay runs", name));
      fd = $fopen({dir, "/", name}, "r");
      if (fd == 0) begin
        Log::error($sformatf("cannot open %s", name));
        return;
      end
      if (at < vif.cycle)
        Log::error($sformatf("frame %s start cycle %0d already passed", name, at));
      start_cycle = at;
      frame_cycle.push_back(at);
      active = 1;
      $display("[%0d] frame %0d from %s at cycle %0d", vif.cycle, frame_cycle.size() - 1, name, at);
    endfunction

    function void abandon();
      if (active) $fclose(fd);
      active = 0;
    endfunction

    // Drive one cycle at the falling edge
    task drive();
      int v, f, i0, q0, i1, q1, n;
      string line;
      if (!vif.run) begin
        vif.adc_valid <= 1'b0;
        vif.adc_frame_start <= 1'b0;
        return;
      end
      if (active && vif.cycle >= start_cycle) begin
        n = next_line(fd, line) ? $sscanf(line, "%h %h %h %h %h %h", v, f, i0, q0, i1, q1) : 0;
        if (n == 6) begin
          vif.adc_valid <= v[0];
          vif.adc_frame_start <= f[0];
          vif.adc_i0 <= i0[7:0];
          vif.adc_q0 <= q0[7:0];
          vif.adc_i1 <= i1[7:0];
          vif.adc_q1 <= q1[7:0];
          return;
        end

        // End the replay at the end of the file, and fail on a line that does not parse
        if (line.len() != 0)
          Log::error($sformatf(
                     "replay of frame %0d stopped at a bad line: %s", frame_cycle.size() - 1, line
                     ));
        $fclose(fd);
        active = 0;
        frames_done++;
        $display("[%0d] replay done", vif.cycle);
      end
      vif.adc_valid <= 1'b1;
      vif.adc_frame_start <= 1'b0;
      vif.adc_i0 <= 8'd0;
      vif.adc_q0 <= 8'd0;
      vif.adc_i1 <= 8'd0;
      vif.adc_q1 <= 8'd0;
    endtask
  endclass

  // AXI4-Lite host
  class LiteHost;
    virtual mrm_tb_if vif;

    // Cycle in which the last write had both its address and data taken
    longint accepted;

    function new(virtual mrm_tb_if vif);
      this.vif = vif;
      accepted = -1;
    endfunction

    function void idle();
      vif.s_axil_awvalid = 1'b0;
      vif.s_axil_wvalid  = 1'b0;
      vif.s_axil_bready  = 1'b0;
      vif.s_axil_arvalid = 1'b0;
      vif.s_axil_rready  = 1'b0;
      vif.s_axil_awprot  = 3'd0;
      vif.s_axil_arprot  = 3'd0;
      vif.s_axil_wstrb   = 4'hF;
      vif.s_axil_awaddr  = '0;
      vif.s_axil_araddr  = '0;
      vif.s_axil_wdata   = '0;
    endfunction

    // Address and data may be offered in either order
    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strobe, output bit [1:0] resp);
      int skew;
      skew = $urandom_range(0, 3);
      vif.s_axil_awaddr = addr;
      vif.s_axil_wdata = data;
      vif.s_axil_wstrb = strobe;
      vif.s_axil_awvalid = (skew != 1);
      vif.s_axil_wvalid = (skew != 2);
      finish_write(resp);
    endtask

    // Offer address and data together from the falling edge that starts
    // cycle target, so that a ready port takes the write in that cycle
    task write_at(longint target, bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
      while (vif.cycle < target) @(negedge vif.clk);
      if (vif.cycle != target)
        Log::error($sformatf("write of %h due in cycle %0d offered in cycle %0d", addr, target,
                             vif.cycle));
      vif.s_axil_awaddr  = addr;
      vif.s_axil_wdata   = data;
      vif.s_axil_wstrb   = 4'hF;
      vif.s_axil_awvalid = 1'b1;
      vif.s_axil_wvalid  = 1'b1;
      finish_write(resp);
      if (accepted != target)
        Log::error($sformatf("write of %h due in cycle %0d taken in cycle %0d", addr, target,
                             accepted));
    endtask

    // Wait for both handshakes, then take the response
    task finish_write(output bit [1:0] resp);
      bit aw_done, w_done;
      aw_done = 0;
      w_done  = 0;
      while (!(aw_done && w_done)) begin
        @(posedge vif.clk);
        if (vif.s_axil_awvalid && vif.s_axil_awready) aw_done = 1;
        if (vif.s_axil_wvalid && vif.s_axil_wready) w_done = 1;
        if (aw_done && w_done) accepted = vif.cycle;
        @(negedge vif.clk);
        vif.s_axil_awvalid = !aw_done;
        vif.s_axil_wvalid  = !w_done;
      end
      vif.s_axil_bready = ($urandom_range(0, 3) != 0);
      forever begin
        @(posedge vif.clk);
        if (vif.s_axil_bvalid && vif.s_axil_bready) begin
          resp = vif.s_axil_bresp;
          break;
        end
        @(negedge vif.clk);
        vif.s_axil_bready = 1'b1;
      end
      @(negedge vif.clk);
      vif.s_axil_bready = 1'b0;
      vif.s_axil_wstrb  = 4'hF;
    endtask

    task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
      vif.s_axil_araddr  = addr;
      vif.s_axil_arvalid = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.s_axil_arready) break;
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.s_axil_arvalid = 1'b0;
      vif.s_axil_rready  = ($urandom_range(0, 3) != 0);
      forever begin
        @(posedge vif.clk);
        if (vif.s_axil_rvalid && vif.s_axil_rready) begin
          data = vif.s_axil_rdata;
          resp = vif.s_axil_rresp;
          break;
        end
        @(negedge vif.clk);
        vif.s_axil_rready = 1'b1;
      end
      @(negedge vif.clk);
      vif.s_axil_rready = 1'b0;
    endtask
  endclass

  // AXI4 memory with backpressure and error injection
  class MemSlave;
    virtual mrm_tb_if vif;
    bit [63:0] mem[longint unsigned];
    bit done[longint unsigned];
    int writes[longint unsigned];
    int aw_ready_pct = 100;
    int w_ready_pct = 100;
    int b_delay_max = 0;
    longint unsigned err_lo = 0;
    longint unsigned err_hi = 0;

    // Accepted bursts waiting for data, and bursts waiting for B
    longint unsigned aw_addr_q[$];
    int aw_len_q[$];
    longint unsigned b_addr_q[$];
    int b_len_q[$];
    bit [1:0] b_resp_q[$];
    longint b_due_q[$];
    longint unsigned beat_addr;
    int beat_index;
    int outstanding;
    longint w_beats;
    int responses[4];

    // Record ring as the host has set it up and released it, and the
    // record bursts offered into it
    longint unsigned ring_base;
    int ring_size;
    int ring_rd;
    int ring_wr;
    int ring_in_flight;
    int ring_records;
    bit ring_offer_open;
    bit lite_aw_taken;
    bit lite_w_taken;
    bit [11:0] lite_addr;
    bit [31:0] lite_data;
    bit [3:0] lite_strobe;
    bit lite_owed;
    bit [11:0] owed_addr;
    bit [31:0] owed_data;

    // Cycle of the last address handshake and write response at each address
    longint last_aw[longint unsigned];
    longint last_b[longint unsigned];

    function new(virtual mrm_tb_if vif);
      this.vif = vif;
      w_beats  = 0;
      ring_records = 0;
      foreach (responses[k]) responses[k] = 0;
      reset_state();
    endfunction

    // A write in flight at reset is abandoned
    function void reset_state();
      aw_addr_q.delete();
      aw_len_q.delete();
      b_addr_q.delete();
      b_len_q.delete();
      b_resp_q.delete();
      b_due_q.delete();
      beat_index  = 0;
      outstanding = 0;
      ring_base = 0;
      ring_size = RING_SIZE_RESET;
      ring_rd = 0;
      ring_wr = 0;
      ring_in_flight = 0;
      ring_offer_open = 0;
      lite_aw_taken = 0;
      lite_w_taken = 0;
      lite_owed = 0;
      last_aw.delete();
      last_b.delete();
    endfunction

    // Slot of the next record, one past RING_WR for each record owed a response
    function int next_record_slot();
      return (ring_wr + ring_in_flight) % ring_size;
    endfunction

    // The next record has no slot: (RING_WR + 1) mod RING_SIZE would equal
    // RING_RD once the records offered so far are written
    function bit ring_full_for_next();
      return (next_record_slot() + 1) % ring_size == ring_rd;
    endfunction

    // Ring slot of a burst that starts a record, or -1
    function int ring_slot(longint unsigned addr);
      longint unsigned offset;
      if (addr < ring_base) return -1;
      offset = addr - ring_base;
      if (offset >= 64 * longint'(ring_size) || offset % 64 != 0) return -1;
      return int'(offset / 64);
    endfunction

    // Check a new record burst against the slots that the host has released.
    // The DMA writes the slots in ring order and never the slot before RING_RD.
    function void check_record_offer();
      int slot, expected;
      slot = ring_slot(vif.m_axi_awaddr);
      if (slot < 0) return;
      ring_records++;
      expected = next_record_slot();
      if (vif.m_axi_awlen != 7)
        Log::error($sformatf("record burst into slot %0d has awlen %0d", slot, vif.m_axi_awlen));
      if (slot != expected)
        Log::error($sformatf("record written into slot %0d, the next slot is %0d", slot, expected));
      if ((slot + 1) % ring_size == ring_rd)
        Log::error($sformatf(
                   "record written into slot %0d of %0d while RING_RD is %0d, so the ring is full",
                   slot,
                   ring_size,
                   ring_rd
                   ));
      ring_in_flight++;
    endfunction

    // Follow the host's ring writes. A RING_RD write frees its slot from the
    // cycle after its handshake, and the other ring registers, which change
    // only while the block is idle, take effect at their OKAY response.
    function void watch_lite();
      bit [15:0] index;
      bit [11:0] word;
      if (vif.s_axil_awvalid && vif.s_axil_awready) begin
        lite_aw_taken = 1;
        lite_addr = vif.s_axil_awaddr;
      end
      if (vif.s_axil_wvalid && vif.s_axil_wready) begin
        lite_w_taken = 1;
        lite_data = vif.s_axil_wdata;
        lite_strobe = vif.s_axil_wstrb;
      end
      if (vif.s_axil_bvalid && vif.s_axil_bready && lite_owed) begin
        lite_owed = 0;
        word = {owed_addr[11:2], 2'b00};
        if (vif.s_axil_bresp == 2'b00) begin
          case (word)
            A_RING_BASE_LO: ring_base[31:0] = {owed_data[31:6], 6'd0};
            A_RING_BASE_HI: ring_base[63:32] = owed_data;
            A_RING_SIZE: begin
              ring_size = int'(owed_data[15:0]);
              ring_rd   = 0;
              ring_wr   = 0;
            end
            default: ;
          endcase
        end
      end
      if (lite_aw_taken && lite_w_taken) begin
        lite_aw_taken = 0;
        lite_w_taken = 0;
        index = lite_data[15:0];
        word = {lite_addr[11:2], 2'b00};
        if (word == A_RING_RD) begin
          if (lite_strobe == 4'hF && int'(index) < ring_size) ring_rd = int'(index);
        end else begin
          lite_owed = 1;
          owed_addr = lite_addr;
          owed_data = lite_data;
        end
      end
    endfunction

    function bit in_error_range(longint unsigned addr);
      return addr >= err_lo && addr < err_hi;
    endfunction

    // Mix SLVERR with DECERR and OKAY with EXOKAY, which the block must treat alike
    function bit [1:0] pick_response(bit error);
      if (error) return ($urandom_range(0, 1) != 0) ? 2'b11 : 2'b10;
      return ($urandom_range(0, 7) == 0) ? 2'b01 : 2'b00;
    endfunction

    // Sample handshakes before the rising edge updates the design
    task sample ();
      longint unsigned addr;
      if (!vif.run) begin
        reset_state();
        return;
      end

      // Write address, checked at its first cycle against the released slots
      if (vif.m_axi_awvalid && !ring_offer_open) check_record_offer();
      ring_offer_open = vif.m_axi_awvalid && !vif.m_axi_awready;
      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        addr = vif.m_axi_awaddr;
        last_aw[addr] = vif.cycle;
        if (vif.m_axi_awid != 0) Log::error("awid not 0");
        if (vif.m_axi_awsize != 3) Log::error("awsize not 3");
        if (vif.m_axi_awburst != 2'b01) Log::error("awburst not INCR");
        if (vif.m_axi_awlen > 15) Log::error($sformatf("awlen %0d above 15", vif.m_axi_awlen));
        if (vif.m_axi_awlock != 0 || vif.m_axi_awcache != 4'b0011 || vif.m_axi_awprot != 0)
          Log::error("awlock, awcache or awprot wrong");
        if (addr[2:0] != 0) Log::error($sformatf("awaddr %h not 8-byte aligned", addr));
        if ((addr & 64'hFFF) + 8 * (64'(vif.m_axi_awlen) + 1) > 4096)
          Log::error($sformatf("burst at %h crosses 4 KB", addr));
        aw_addr_q.push_back(addr);
        aw_len_q.push_back(int'(vif.m_axi_awlen));
        outstanding++;
        if (outstanding > 4) Log::error($sformatf("%0d bursts outstanding", outstanding));
      end

      // Write data
      if (vif.m_axi_wvalid && vif.m_axi_wready) begin
        if (aw_addr_q.size() == 0) begin
          Log::error("write data ahead of its address");
        end else begin
          addr = aw_addr_q[0] + 8 * beat_index;
          if (vif.m_axi_wstrb != 8'hFF) Log::error("wstrb not FF");
          mem[addr] = vif.m_axi_wdata;
          writes[addr] = writes.exists(addr) ? writes[addr] + 1 : 1;
          w_beats++;
          if (vif.m_axi_wlast != (beat_index == aw_len_q[0]))
            Log::error($sformatf("wlast wrong at beat %0d of %0d", beat_index, aw_len_q[0]));
          if (beat_index == aw_len_q[0]) begin
            b_addr_q.push_back(aw_addr_q[0]);
            b_len_q.push_back(aw_len_q[0]);
            b_resp_q.push_back(pick_response(in_error_range(aw_addr_q[0])));
            b_due_q.push_back(vif.cycle + longint'($urandom_range(0, b_delay_max)));
            void'(aw_addr_q.pop_front());
            void'(aw_len_q.pop_front());
            beat_index = 0;
          end else begin
            beat_index++;
          end
        end
      end

      // Write response, which moves the write index past a record
      if (vif.m_axi_bvalid && vif.m_axi_bready) begin
        if (ring_slot(b_addr_q[0]) >= 0) begin
          ring_wr = (ring_wr + 1) % ring_size;
          ring_in_flight--;
        end
        for (int k = 0; k <= b_len_q[0]; k++) begin
          done[b_addr_q[0]+8*k]   = 1;
          last_b[b_addr_q[0]+8*k] = vif.cycle;
        end
        responses[b_resp_q[0]]++;
        void'(b_addr_q.pop_front());
        void'(b_len_q.pop_front());
        void'(b_resp_q.pop_front());
        void'(b_due_q.pop_front());
        outstanding--;
      end
      watch_lite();
    endtask

    // Fail a burst whose address was taken but whose data never came
    function void check_closed();
      if (aw_addr_q.size() != 0)
        Log::error($sformatf(
                   "%0d bursts owe data at the end, the first at %h after %0d beats",
                   aw_addr_q.size(),
                   aw_addr_q[0],
                   beat_index
                   ));
      $display("%0d write beats, responses OKAY %0d, EXOKAY %0d, SLVERR %0d, DECERR %0d", w_beats,
               responses[0], responses[1], responses[2], responses[3]);
      $display("%0d record bursts checked against the released ring slots", ring_records);
    endfunction

    task drive();
      if (!vif.run) begin
        vif.m_axi_awready <= 1'b0;
        vif.m_axi_wready <= 1'b0;
        vif.m_axi_bvalid <= 1'b0;
        vif.m_axi_bid <= 4'd0;
        vif.m_axi_bresp <= 2'b00;
        return;
      end
      vif.m_axi_awready <= ($urandom_range(1, 100) <= aw_ready_pct);
      vif.m_axi_wready <= ($urandom_range(1, 100) <= w_ready_pct);
      vif.m_axi_bid <= 4'($urandom_range(0, 15));
      if (b_addr_q.size() != 0 && vif.cycle >= b_due_q[0]) begin
        vif.m_axi_bvalid <= 1'b1;
        vif.m_axi_bresp  <= b_resp_q[0];
      end else begin
        vif.m_axi_bvalid <= 1'b0;
        vif.m_axi_bresp  <= 2'b00;
      end
    endtask
  endclass

  // Compares memory with the model's expected words
  class Scoreboard;
    MemSlave memory;
    AdcDriver adc;
    string dir;
    int compared;
    int mismatched;
    int masked;

    // Write count of every address that an expected file names, masked or
    // not, when that file was compared
    int seen[longint unsigned];

    function new(MemSlave memory, AdcDriver adc, string dir);
      this.memory = memory;
      this.adc = adc;
      this.dir = dir;
    endfunction

    // Compare memory with one expected file and return its mismatches. A
    // quiet compare only counts them, and leaves the statistics, the list of
    // named words and the error log alone.
    function int check(string name, bit quiet = 0);
      int fd, n, kind, frame, count, lines;
      longint unsigned addr;
      bit [63:0] data, mask, expected, frame_ts;
      string line;
      int bad;
      bad   = 0;
      count = 0;
      lines = 0;
      fd    = $fopen({dir, "/", name}, "r");
      if (fd == 0) begin
        Log::error($sformatf("cannot open %s", name));
        return -1;
      end
      while (next_line(
          fd, line
      )) begin
        lines++;
        n = $sscanf(line, "%h %h %h %d %d", addr, data, mask, kind, frame);
        if (n != 5) begin
          Log::error($sformatf("%s: line %0d does not parse: %s", name, lines, line));
          bad++;
          continue;
        end
        if (!quiet) seen[addr] = memory.writes.exists(addr) ? memory.writes[addr] : 0;

        // Count a word under a zero mask apart, because it compares nothing
        if (mask == 0) begin
          if (!quiet) masked++;
          continue;
        end
        expected = data;
        if (kind != 0) begin
          if (frame < 0 || frame >= adc.frame_cycle.size()) begin
            Log::error($sformatf("%s names frame %0d, which never started", name, frame));
            bad++;
            break;
          end
          frame_ts = (64'(adc.frame_cycle[frame]) * 2) & 64'hFFFF_FFFF_FFFF;
          if (kind == 1) expected = data | frame_ts;
          else expected = data + (frame_ts << 6);
        end
        count++;
        if (!memory.mem.exists(addr)) begin
          bad++;
          if (!quiet)
            Log::error($sformatf("%s: %h never written, expected %h", name, addr, expected));
        end else if (((memory.mem[addr] ^ expected) & mask) != 0) begin
          bad++;
          if (!quiet)
            Log::error(
                $sformatf(
                "%s: %h expected %h observed %h",
                name,
                addr,
                expected & mask,
                memory.mem[addr] & mask
                ));
        end
      end
      $fclose(fd);
      if (count == 0) begin
        Log::error($sformatf("%s compares no word", name));
        bad++;
      end
      if (quiet) return bad;
      compared += count;
      mismatched += bad;
      $display("[%0d] %s: %0d words compared, %0d mismatches", adc.vif.cycle, name, count, bad);
      return bad;
    endfunction

    // Compare memory with the first of two expected files that it matches
    // whole, for an outcome that the specification leaves open. When neither
    // matches, the first is compared and its mismatches fail the test.
    function void check_either(string first, string second);
      string chosen;
      chosen = first;
      if (check(first, 1) != 0 && check(second, 1) == 0) chosen = second;
      $display("[%0d] memory taken as the outcome of %s", adc.vif.cycle, chosen);
      void'(check(chosen));
    endfunction

    // Forget the compared words at a reset, as the memory model forgets its words
    function void forget();
      seen.delete();
    endfunction

    // Fail on every word in memory that no expected file named since the
    // last reset, and on every word written again after its last compare
    function void check_unexpected();
      int outside, again;
      outside = 0;
      again   = 0;
      foreach (memory.mem[addr]) begin
        if (!seen.exists(addr)) begin
          outside++;
          if (outside <= 8)
            Log::error($sformatf(
                       "%h written with %h, which no expected file names", addr, memory.mem[addr]));
        end else if (memory.writes[addr] != seen[addr]) begin
          again++;
          if (again <= 8)
            Log::error($sformatf(
                       "%h written %0d times, %0d of them after its last compare",
                       addr,
                       memory.writes[addr],
                       memory.writes[addr] - seen[addr]
                       ));
        end
      end
      if (outside > 8)
        Log::error($sformatf("%0d words written outside the expected words", outside));
      if (again > 8) Log::error($sformatf("%0d words written again after their compare", again));
      $display(
          "%0d words in memory, %0d outside the expected words, %0d written after their compare",
          memory.mem.size(), outside, again);
    endfunction
  endclass

endpackage
