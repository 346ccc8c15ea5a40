// Verify build testbench classes

package mrm_tbv_pkg;
  import mrm_tb_pkg::*;

  localparam int FLAG_NO_STALL = 1;
  localparam int FLAG_SPAN_END = 2;
  localparam int FLAG_BIND = 4;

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

  // Stream port while the record ring is full. s_axis_tready must stay low
  // while the next record has no slot and no capture is open, and the cycles
  // from a release to the next ready are printed.
  class RingStallCheck;
    virtual mrm_tb_if vif;
    virtual mrm_tbv_stream_if sif;
    MemSlave memory;
    bit capture_open;
    bit was_full;
    longint freed_cycle;
    longint blocked_cycles;

    function new(virtual mrm_tb_if vif, virtual mrm_tbv_stream_if sif, MemSlave memory);
      this.vif = vif;
      this.sif = sif;
      this.memory = memory;
      blocked_cycles = 0;
      reset_state();
    endfunction

    function void reset_state();
      capture_open = 0;
      was_full = 0;
      freed_cycle = -1;
    endfunction

    // Check one cycle against the ring state before this edge, so call it
    // ahead of the memory's sample
    function void sample ();
      bit full;
      if (!vif.run) begin
        reset_state();
        return;
      end
      full = memory.ring_full_for_next();

      // Ready while the ring is full
      if (full && !capture_open) begin
        blocked_cycles++;
        if (sif.s_axis_tready)
          Log::error($sformatf(
                     "[%0d] s_axis_tready high while the ring has no slot for the next record (RING_WR %0d, RING_RD %0d, RING_SIZE %0d)",
                     vif.cycle,
                     memory.ring_wr,
                     memory.ring_rd,
                     memory.ring_size
                     ));
      end

      // Report the delay from the release to the next ready
      if (was_full && !full) freed_cycle = vif.cycle;
      was_full = full;
      if (sif.s_axis_tready && freed_cycle >= 0) begin
        $display("[%0d] s_axis_tready high %0d cycles after the ring slot was freed",
                 vif.cycle, vif.cycle - freed_cycle);
        freed_cycle = -1;
      end

      // Track the open capture from the accepted beats
      if (sif.s_axis_tvalid && sif.s_axis_tready) begin
        if (sif.s_axis_tuser) capture_open = 1;
        else if (sif.s_axis_tlast) capture_open = 0;
      end
    endfunction
  endclass

endpackage
