// Verify build testbench classes

package mrm_tbv_pkg;
  import mrm_tb_pkg::*;

  localparam int FLAG_NO_STALL = 1;
  localparam int FLAG_SPAN_END = 2;
  localparam int FLAG_BIND = 4;
  localparam bit [11:0] RING_RD_ADDR = 12'h110;

  // AXI4-Stream source replaying beat files, one beat a line:
  // idle cycles before the beat, TUSER, TLAST, flags, TDATA
  class StreamDriver;
    virtual mrm_tb_if vif;
    virtual mrm_tbv_stream_if sif;
    string dir;
    string files[$];
    int fd;
    bit file_open;

    // Beat on offer
    bit have;
    int wait_cycles;
    bit user;
    bit last;
    int flags;
    bit [63:0] data;

    // Statistics and checks
    longint accepted;
    longint span_beats;
    longint stalls;
    longint span_end_cycle;
    bit span_end_seen;
    int low_cycles;
    longint last_accept;

    // Cycle from which the next beat flagged as holding EARLIEST is offered,
    // or -1 until that beat is loaded
    longint bind_offer;

    function new(virtual mrm_tb_if vif, virtual mrm_tbv_stream_if sif, string dir);
      this.vif = vif;
      this.sif = sif;
      this.dir = dir;
      file_open = 0;
      have = 0;
      accepted = 0;
      span_beats = 0;
      stalls = 0;
      span_end_seen = 0;
      low_cycles = 0;
      last_accept = -2;
      bind_offer = -1;
    endfunction

    function void enqueue(string name);
      files.push_back(name);
    endfunction

    function bit idle();
      return !have && !file_open && files.size() == 0;
    endfunction

    // Drop everything on reset; the port may lose the beat on offer
    function void abandon();
      if (file_open) $fclose(fd);
      file_open = 0;
      files.delete();
      have = 0;
      low_cycles = 0;
      last_accept = -2;
      bind_offer = -1;
    endfunction

    function void load();
      int n;
      int gap_value, user_value, last_value;
      string line;
      while (!have) begin
        if (!file_open) begin
          if (files.size() == 0) return;
          fd = $fopen({dir, "/", files[0]}, "r");
          if (fd == 0) begin
            Log::error($sformatf("cannot open %s", files[0]));
            void'(files.pop_front());
            continue;
          end
          $display("[%0d] stream %s started", vif.cycle, files[0]);
          void'(files.pop_front());
          file_open = 1;
        end
        n = next_line(fd, line) ?
            $sscanf(line, "%d %d %d %d %h", gap_value, user_value, last_value, flags, data) : 0;
        if (n == 5) begin
          wait_cycles = gap_value;
          user = user_value[0];
          last = last_value[0];
          have = 1;
          if ((flags & FLAG_BIND) != 0) bind_offer = vif.cycle + longint'(wait_cycles);
        end else begin
          // Stop the file at a line that does not parse, and fail the test
          if (line.len() != 0) Log::error($sformatf("stream line does not parse: %s", line));
          $fclose(fd);
          file_open = 0;
          $display("[%0d] stream file done, %0d beats accepted so far", vif.cycle, accepted);
        end
      end
    endfunction

    // Handshake and ready checks, before the rising edge updates the design
    function void sample ();
      if (!vif.run) return;
      if (low_cycles > 0) begin
        if (sif.s_axis_tready)
          Log::error($sformatf("[%0d] s_axis_tready high with no job armed", vif.cycle));
        low_cycles--;
      end
      if (!sif.s_axis_tvalid) return;
      if (sif.s_axis_tready) begin
        if (vif.cycle == last_accept + 1)
          Log::error($sformatf("[%0d] stream beats accepted in two cycles in a row", vif.cycle));
        last_accept = vif.cycle;
        accepted++;
        if ((flags & FLAG_NO_STALL) != 0) span_beats++;
        if ((flags & FLAG_BIND) != 0)
          $display("[%0d] beat holding EARLIEST accepted", vif.cycle);
        if ((flags & FLAG_SPAN_END) != 0) begin
          span_end_cycle = vif.cycle;
          span_end_seen  = 1;
        end
        have = 0;
      end else if ((flags & FLAG_NO_STALL) != 0) begin
        stalls++;
        Log::error($sformatf("[%0d] stream stalled inside the span", vif.cycle));
      end
    endfunction

    // Drive one cycle at the falling edge
    function void drive();
      if (!vif.run) begin
        sif.s_axis_tvalid <= 1'b0;
        return;
      end
      load();
      if (have && wait_cycles > 0) begin
        wait_cycles--;
        sif.s_axis_tvalid <= 1'b0;
      end else if (have) begin
        sif.s_axis_tvalid <= 1'b1;
        sif.s_axis_tdata  <= data;
        sif.s_axis_tuser  <= user;
        sif.s_axis_tlast  <= last;
      end else begin
        sif.s_axis_tvalid <= 1'b0;
        sif.s_axis_tdata  <= 64'd0;
        sif.s_axis_tuser  <= 1'b0;
        sif.s_axis_tlast  <= 1'b0;
      end
    endfunction
  endclass

  // Record ring checks at the ports: every record burst goes to the slot that
  // RING_WR names and only into a slot that RING_RD has released, and
  // s_axis_tready stays low while the ring holds no slot for the next record.
  // The ring registers follow the host's writes from their handshake, which is
  // the earliest cycle the block can act on them, and a write answered with an
  // error is undone.
  class RecordRingMonitor;
    virtual mrm_tb_if vif;
    virtual mrm_tbv_stream_if sif;

    // Ring registers as the host wrote them, and the slot of the last record
    longint unsigned base;
    int size;
    int rd;
    int last_slot;

    // Register write in progress, and the ring registers before it
    bit lite_aw;
    bit lite_w;
    bit [11:0] lite_addr;
    bit [31:0] lite_data;
    bit [3:0] lite_strobe;
    bit lite_ring;
    longint unsigned saved_base;
    int saved_size;
    int saved_rd;
    int saved_slot;

    // Capture open at the stream port, from the beats it accepted
    bit capture_open;

    // Bursts owed a response, and the last address and response cycles
    longint unsigned burst_addr_q[$];
    int burst_len_q[$];
    longint last_aw[longint unsigned];
    longint last_b[longint unsigned];

    // Counts for the summary, and the cycle of the last write that gave the
    // next record a slot, until s_axis_tready next rises
    longint records;
    longint blocked_cycles;
    longint freed_cycle;

    function new(virtual mrm_tb_if vif, virtual mrm_tbv_stream_if sif);
      this.vif = vif;
      this.sif = sif;
      records = 0;
      blocked_cycles = 0;
      reset_state();
    endfunction

    function void reset_state();
      base = 0;
      size = RING_SIZE_RESET;
      rd = 0;
      last_slot = -1;
      lite_aw = 0;
      lite_w = 0;
      lite_ring = 0;
      capture_open = 0;
      freed_cycle = -1;
      burst_addr_q.delete();
      burst_len_q.delete();
      last_aw.delete();
      last_b.delete();
    endfunction

    function int next_slot();
      return (last_slot + 1) % size;
    endfunction

    // The record of the next job has no slot: (RING_WR + 1) mod RING_SIZE
    // equals RING_RD once that record would be written
    function bit blocked();
      return (next_slot() + 1) % size == rd;
    endfunction

    function bit in_ring(longint unsigned addr);
      return addr >= base && addr - base < 64 * longint'(size);
    endfunction

    // Apply a register write that both handshakes have taken
    function void host_write();
      bit [11:0] word;
      word = {lite_addr[11:2], 2'b00};
      lite_ring = 0;
      if (lite_strobe != 4'hF) return;
      if (word != A_RING_BASE_LO && word != A_RING_BASE_HI && word != A_RING_SIZE &&
          word != RING_RD_ADDR)
        return;
      lite_ring  = 1;
      saved_base = base;
      saved_size = size;
      saved_rd   = rd;
      saved_slot = last_slot;
      if (word == A_RING_BASE_LO) begin
        base[31:0] = {lite_data[31:6], 6'd0};
      end else if (word == A_RING_BASE_HI) begin
        base[63:32] = lite_data;
      end else if (word == A_RING_SIZE) begin
        // Keep the modulus valid until the error response undoes the write
        size = int'(lite_data[15:0]);
        if (size < 2) size = 2;
        rd = 0;
        last_slot = -1;
      end else begin
        rd = int'(lite_data[15:0]);
      end
    endfunction

    // Check and follow one cycle, before the rising edge updates the design
    function void sample ();
      longint unsigned addr;
      int slot;
      if (!vif.run) begin
        reset_state();
        return;
      end

      // Stream port while the ring is full
      if (blocked() && !capture_open) begin
        blocked_cycles++;
        if (sif.s_axis_tready)
          Log::error($sformatf(
                     "[%0d] s_axis_tready high while the ring has no slot for the next record (slot %0d, RING_RD %0d, RING_SIZE %0d)",
                     vif.cycle,
                     next_slot(),
                     rd,
                     size
                     ));
      end
      if (sif.s_axis_tready && freed_cycle >= 0) begin
        $display("[%0d] s_axis_tready high %0d cycles after the write that freed the slot",
                 vif.cycle, vif.cycle - freed_cycle);
        freed_cycle = -1;
      end
      if (sif.s_axis_tvalid && sif.s_axis_tready) begin
        if (sif.s_axis_tuser) capture_open = 1;
        else if (sif.s_axis_tlast) capture_open = 0;
      end

      // Record bursts
      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        addr = vif.m_axi_awaddr;
        last_aw[addr] = vif.cycle;
        burst_addr_q.push_back(addr);
        burst_len_q.push_back(int'(vif.m_axi_awlen));
        if (in_ring(addr)) begin
          slot = int'((addr - base) / 64);
          if ((slot + 1) % size == rd)
            Log::error($sformatf(
                       "[%0d] record burst at %h into slot %0d, which RING_RD %0d has not released",
                       vif.cycle,
                       addr,
                       slot,
                       rd
                       ));
          if ((addr - base) % 64 == 0) begin
            if (slot != next_slot())
              Log::error($sformatf(
                         "[%0d] record written to slot %0d, expected slot %0d",
                         vif.cycle,
                         slot,
                         next_slot()
                         ));
            last_slot = slot;
            records++;
          end
        end
      end
      if (vif.m_axi_bvalid && vif.m_axi_bready && burst_addr_q.size() != 0) begin
        for (int k = 0; k <= burst_len_q[0]; k++) last_b[burst_addr_q[0]+8*k] = vif.cycle;
        void'(burst_addr_q.pop_front());
        void'(burst_len_q.pop_front());
      end

      // Register writes, undone when answered with an error
      if (vif.s_axil_bvalid && vif.s_axil_bready) begin
        if (lite_ring && vif.s_axil_bresp != 2'b00) begin
          base = saved_base;
          size = saved_size;
          rd = saved_rd;
          last_slot = saved_slot;
        end
        lite_ring = 0;
      end
      if (vif.s_axil_awvalid && vif.s_axil_awready) begin
        lite_aw   = 1;
        lite_addr = vif.s_axil_awaddr;
      end
      if (vif.s_axil_wvalid && vif.s_axil_wready) begin
        lite_w = 1;
        lite_data = vif.s_axil_wdata;
        lite_strobe = vif.s_axil_wstrb;
      end
      if (lite_aw && lite_w) begin
        bit was_blocked;
        was_blocked = blocked();
        host_write();
        if (was_blocked && !blocked()) freed_cycle = vif.cycle;
        lite_aw = 0;
        lite_w  = 0;
      end
    endfunction
  endclass

endpackage
