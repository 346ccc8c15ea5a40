// DMA scoreboard

module mrm_dma_scoreboard #(
    parameter int LANES = 128,
    parameter int WMAX  = 1024
) (
    input logic                            clk,
    input logic                            rst_n,
    input longint                          cycle,
    input logic                            seq_rec_valid,
    input logic                            dma_rec_ready,
    input logic   [                 511:0] seq_rec_data,
    input logic                            seq_rec_snap,
    input logic                            seq_rec_met,
    input logic   [                   4:0] seq_rec_met_beats,
    input logic   [                  10:0] seq_rec_window,
    input logic   [                  63:0] seq_rec_snap_addr,
    input logic   [                  63:0] seq_rec_met_addr,
    input logic   [                  63:0] reg_ring_base,
    input logic   [                  15:0] reg_ring_size,
    input logic   [                  15:0] reg_ring_rd,
    input logic                            reg_ring_clear,
    input logic   [                  15:0] dma_ring_wr,
    input logic                            dma_ring_free,
    input logic                            dma_rd_req,
    input logic   [$clog2(WMAX/LANES)-1:0] dma_rd_row,
    input logic   [     $clog2(LANES)-1:0] dma_rd_lane,
    input logic                            cor_lane_valid,
    input logic                            dma_met_req,
    input logic   [                   7:0] dma_met_idx,
    input logic                            chk_met_valid,
    input logic                            dma_irq_rec_written,
    input logic                            dma_irq_block_done,
    input logic                            dma_irq_err,
    input logic   [                  15:0] dma_err_seq,
    input logic   [                   1:0] dma_err_kind,
    input logic                            dma_busy,
    input logic                            dma_src_busy,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic   [                  63:0] m_axi_awaddr,
    input logic   [                   7:0] m_axi_awlen,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic   [                  63:0] m_axi_wdata,
    input logic                            m_axi_wlast,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,
    input logic   [                   1:0] m_axi_bresp
);

  import mrm_dma_tb_pkg::*;

  localparam int ROWS = WMAX / LANES;

  // Cycles allowed for pulses and status levels to follow their cause
  localparam int PULSE_WINDOW = 4;

  // IRQ_STATUS must show a bit by the third cycle after the write response
  // that causes it, and the register slave takes the DMA's pulse into
  // IRQ_STATUS at the next edge
  localparam int IRQ_STATUS_LIMIT = 3;
  localparam int IRQ_REGISTER_STAGES = 1;
  localparam int IRQ_PULSE_LIMIT = IRQ_STATUS_LIMIT - IRQ_REGISTER_STAGES;
  localparam int IDLE_SETTLE = 4;
  localparam int SRC_IDLE_SETTLE = 8;
  localparam int FAIL_LINES_PER_KIND = 5;
  localparam longint HANG_CYCLES = 40000;

  typedef struct {
    int uid;
    int seg;
    int start;
    int beats;
    int done;
  } burst_t;

  typedef struct {
    logic [15:0] seq;
    logic [1:0]  kind;
    longint      cycle;
  } err_event_t;

  dma_job                         jobs                       [       $];
  int                             pending                    [       $];
  int                             advance_queue              [       $];
  burst_t                         w_queue                    [       $];
  burst_t                         b_queue                    [       $];
  err_event_t                     err_queue                  [       $];
  longint                         block_done_queue           [       $];
  longint                         rec_done_queue             [       $];
  longint                         rec_pulse_queue            [       $];
  longint                         rec_advance_queue          [       $];
  int                             irq_latency_min = 1000;
  int                             irq_latency_max = -1;
  int                             irq_latency_checks = 0;
  int                             lane_requests              [       $];
  int                             lanes_requested = 0;
  int                             lanes_seen = 0;
  int                             met_requests               [       $];
  int                             errors = 0;
  logic       [             15:0] sb_slot = '0;
  logic       [             15:0] sb_wr_prev = '0;
  bit                             sb_in_reset = 1'b1;
  longint                         clear_cycle = -10;
  int                             rec_written_balance = 0;
  int                             balance_age = 0;
  int                             idle_run = 0;
  int                             src_idle_run = 0;
  int                             src_hold_run = 0;
  int                             src_hold_max = 0;
  bit                             reset_flagged = 1'b0;
  int                             src_uid = -1;
  logic       [MET_BEATS_MAX-1:0] met_seen;
  logic       [             15:0] ring_rd_prev = '0;
  logic       [             15:0] ring_size_prev = 16'd2;
  longint                         last_progress = 0;

  // Coverage of what the run exercised
  int                             cov_jobs_done = 0;
  int                             cov_abandoned = 0;
  int                             cov_snapshots = 0;
  int                             cov_metrics = 0;
  int                             cov_metrics_span = 0;
  int                             cov_metrics_longest = 0;
  int                             cov_split_4k = 0;
  int                             cov_err_seg                [SEGMENTS];
  int                             cov_adv_after_err = 0;
  int                             cov_ring_full_wait = 0;
  int                             cov_first_cycle_accept = 0;
  bit                             sb_first_cycle = 1'b0;
  int                             cov_record_overtake = 0;
  int                             cov_free_low = 0;
  int                             cov_free_taken_low = 0;
  int                             cov_free_rd_lag = 0;
  int                             cov_src_checks = 0;
  int                             cov_block_done = 0;

  initial for (int seg = 0; seg < SEGMENTS; seg++) cov_err_seg[seg] = 0;

  int fail_kinds[string];

  // Count failures by the text ahead of the first number, so a summary can
  // be printed once the per-line reports stop
  task automatic fail(string text);
    string kind;
    int stop;
    errors++;
    stop = 0;
    while (stop < text.len() && stop < 48 && !(text[stop] >= "0" && text[stop] <= "9")) stop++;
    kind = text.substr(0, stop - 1);
    if (fail_kinds.exists(kind)) fail_kinds[kind]++;
    else fail_kinds[kind] = 1;
    if (fail_kinds[kind] <= FAIL_LINES_PER_KIND) $display("%0t ERROR scoreboard: %s", $time, text);
  endtask

  // Measure a pulse against the write response that caused it
  task automatic check_irq_latency(string name, longint response_cycle);
    int latency;
    latency = int'(cycle - response_cycle);
    irq_latency_checks++;
    if (latency < irq_latency_min) irq_latency_min = latency;
    if (latency > irq_latency_max) irq_latency_max = latency;
    if (latency > IRQ_PULSE_LIMIT)
      fail($sformatf(
           "%s pulse %0d cycles after its write response, so IRQ_STATUS shows it in cycle %0d, limit %0d",
           name,
           latency,
           latency + IRQ_REGISTER_STAGES,
           IRQ_STATUS_LIMIT
           ));
  endtask

  function automatic bit src_complete();
    dma_job job;
    if (src_uid < 0) return 1'b1;
    job = jobs[src_uid];
    if (job.snap && lanes_seen != job.window) return 1'b0;
    if (job.met && met_seen != (MET_BEATS_MAX'(1) << job.met_beats) - 1'b1) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit job_done(dma_job job);
    for (int seg = 0; seg < SEGMENTS; seg++) if (!job.all_responded(seg)) return 1'b0;
    return 1'b1;
  endfunction

  // Return whether a slot is free beyond the records taken, for the ring
  // state of this cycle against a given RING_RD and the size of that ring
  function automatic bit expected_free(logic [15:0] ring_rd, logic [15:0] ring_size, int taken);
    int used;
    used = (int'(dma_ring_wr) - int'(ring_rd) + int'(ring_size)) % int'(ring_size);
    return (used + taken) < int'(ring_size) - 1;
  endfunction

  task automatic abandon_all();
    foreach (pending[index]) cov_abandoned++;
    pending.delete();
    advance_queue.delete();
    w_queue.delete();
    b_queue.delete();
    err_queue.delete();
    block_done_queue.delete();
    rec_done_queue.delete();
    rec_pulse_queue.delete();
    rec_advance_queue.delete();
    lane_requests.delete();
    met_requests.delete();
    src_uid = -1;
    sb_slot = '0;
    sb_wr_prev = '0;
    rec_written_balance = 0;
    balance_age = 0;
  endtask

  // Find the segment whose next beat sits at this address
  task automatic find_segment(logic [63:0] address, output int uid, output int seg);
    dma_job job;
    uid = -1;
    seg = -1;
    foreach (pending[index]) begin
      job = jobs[pending[index]];
      for (int candidate = 0; candidate < SEGMENTS; candidate++) begin
        if (!job.all_issued(
                candidate
            ) && job.seg_base[candidate] + 64'(8 * job.seg_issued[candidate]) == address) begin
          uid = job.uid;
          seg = candidate;
          return;
        end
      end
    end
  endtask

  task automatic check_order(dma_job job, int seg);
    dma_job older;
    case (seg)
      SEG_RECORD: begin
        foreach (pending[index]) begin
          older = jobs[pending[index]];
          if (older.uid < job.uid && !older.all_issued(SEG_RECORD))
            fail($sformatf("record seq %04h issued before record seq %04h", job.seq, older.seq));
          if (older.uid < job.uid && (!older.all_issued(
                  SEG_SNAP_TRAILER
              ) || !older.all_issued(
                  SEG_MET_TRAILER
              )))
            cov_record_overtake++;
        end
        if (job.seg_issued[SEG_RECORD] == 0 &&
            (int'(job.slot) + 1) % int'(reg_ring_size) == int'(reg_ring_rd))
          fail($sformatf(
               "record seq %04h written to slot %0d while the ring is full (RING_RD %0d)",
               job.seq,
               job.slot,
               reg_ring_rd
               ));
      end
      SEG_SNAP: begin
        if (!job.all_issued(SEG_RECORD))
          fail($sformatf("snapshot of seq %04h issued before its record", job.seq));
      end
      SEG_SNAP_TRAILER: begin
        if (!job.all_responded(SEG_SNAP))
          fail($sformatf(
               "snapshot trailer of seq %04h issued with %0d of %0d data beats answered",
               job.seq,
               job.seg_responded[SEG_SNAP],
               job.seg_total[SEG_SNAP]
               ));
      end
      SEG_MET: begin
        if (!job.all_issued(SEG_RECORD) || !job.all_issued(SEG_SNAP))
          fail($sformatf("metrics of seq %04h issued before its record or snapshot", job.seq));
      end
      default: begin
        if (!job.all_responded(SEG_MET))
          fail($sformatf(
               "metrics trailer of seq %04h issued with %0d of %0d data beats answered",
               job.seq,
               job.seg_responded[SEG_MET],
               job.seg_total[SEG_MET]
               ));
        if (!job.all_issued(SEG_SNAP_TRAILER))
          fail($sformatf("metrics trailer of seq %04h issued before the snapshot trailer", job.seq
               ));
      end
    endcase
  endtask

  always @(posedge clk) begin
    dma_job job;
    burst_t burst;
    err_event_t event_entry;
    int uid;
    int seg;
    int beats;
    int index;
    bit free_now;
    bit first_cycle;
    bit second_cycle;
    logic [63:0] expected;

    if (!rst_n) begin
      // Nothing may leave or enter while the DMA is in reset
      if (cycle >= 2 && !reset_flagged && (m_axi_awvalid || m_axi_wvalid || m_axi_bready ||
                                           dma_rec_ready || dma_irq_rec_written ||
                                           dma_irq_block_done || dma_irq_err)) begin
        fail($sformatf(
             "DMA active in reset: awvalid %0d wvalid %0d bready %0d rec_ready %0d irq %0d%0d%0d",
             m_axi_awvalid,
             m_axi_wvalid,
             m_axi_bready,
             dma_rec_ready,
             dma_irq_rec_written,
             dma_irq_block_done,
             dma_irq_err
             ));
        reset_flagged = 1'b1;
      end
      if (!sb_in_reset) abandon_all();
      sb_in_reset = 1'b1;
      ring_rd_prev = reg_ring_rd;
      ring_size_prev = reg_ring_size;
      sb_first_cycle = 1'b0;
    end else begin
      first_cycle = sb_in_reset;
      second_cycle = sb_first_cycle;
      sb_in_reset = 1'b0;
      sb_first_cycle = first_cycle;
      reset_flagged = 1'b0;

      // The record port opens through its own ready flop, one cycle after reset
      if (first_cycle) begin
        if (dma_ring_wr != 16'd0) fail($sformatf("RING_WR %0d after reset", dma_ring_wr));
        if (dma_busy || dma_src_busy) fail("DMA busy in the first cycle after reset");
        if (dma_rec_ready) fail("record port ready in the first cycle after reset");
      end
      if (second_cycle && seq_rec_valid) begin
        if (dma_rec_ready) cov_first_cycle_accept++;
        else fail("record offered in the first cycle after reset was not accepted in the second");
      end


      // Status levels, against what was taken before this cycle
      if (pending.size() != 0 && !dma_busy)
        fail($sformatf("dma_busy low while record seq %04h is being written", jobs[pending[0]].seq
             ));
      idle_run = (pending.size() != 0) ? 0 : idle_run + 1;
      if (idle_run > IDLE_SETTLE && dma_busy) fail("dma_busy high with nothing to write");
      if (!src_complete()) begin
        cov_src_checks++;
        if (!dma_src_busy)
          fail($sformatf(
               "dma_src_busy low before the CIR and metrics of seq %04h were read out",
               jobs[src_uid].seq
               ));
      end
      // Release the source by the job's last write response at the latest,
      // because nothing can still be read after it
      if (src_complete() && dma_src_busy) begin
        src_hold_run++;
        if (src_hold_run > src_hold_max) src_hold_max = src_hold_run;
      end else begin
        src_hold_run = 0;
      end
      src_idle_run = (src_uid < 0 || jobs[src_uid].complete) ? src_idle_run + 1 : 0;
      if (src_idle_run > SRC_IDLE_SETTLE && dma_src_busy)
        fail($sformatf(
             "dma_src_busy high %0d cycles after the last write of the job that was read",
             src_idle_run
             ));

      // Ring write index, clear and REC_WRITTEN
      if (clear_cycle == cycle - 1) begin
        if (dma_ring_wr != 16'd0) fail($sformatf("RING_WR %0d after reg_ring_clear", dma_ring_wr));
        sb_wr_prev = dma_ring_wr;
      end else if (dma_ring_wr != sb_wr_prev) begin
        if (advance_queue.size() == 0) begin
          fail($sformatf(
               "RING_WR moved from %0d to %0d with no record written", sb_wr_prev, dma_ring_wr));
        end else begin
          job = jobs[advance_queue.pop_front()];
          if (int'(dma_ring_wr) != (int'(sb_wr_prev) + 1) % int'(reg_ring_size))
            fail($sformatf(
                 "RING_WR moved from %0d to %0d (size %0d)", sb_wr_prev, dma_ring_wr, reg_ring_size
                 ));
          if (job.slot != int'(sb_wr_prev))
            fail($sformatf(
                 "RING_WR passed slot %0d, record seq %04h went to slot %0d",
                 sb_wr_prev,
                 job.seq,
                 job.slot
                 ));
          if (!job.all_responded(SEG_RECORD))
            fail($sformatf("RING_WR advanced before the write response of record seq %04h", job.seq
                 ));
          if (job.seg_error[SEG_RECORD]) cov_adv_after_err++;
          rec_written_balance++;
          rec_advance_queue.push_back(cycle);
        end
        sb_wr_prev = dma_ring_wr;
      end
      if (advance_queue.size() != 0) begin
        job = jobs[advance_queue[0]];
        if (job.all_responded(
                SEG_RECORD
            ) && !job.advance_late &&
                cycle > job.seg_done_cycle[SEG_RECORD] + longint'(PULSE_WINDOW)) begin
          job.advance_late = 1'b1;
          fail($sformatf(
               "RING_WR did not advance after the response of record seq %04h%s",
               job.seq,
               job.seg_error[SEG_RECORD] ? " (error response)" : ""
               ));
        end
      end
      if (dma_irq_rec_written) begin
        rec_written_balance--;
        if (rec_done_queue.size() == 0) fail("REC_WRITTEN pulse with no record answered");
        else check_irq_latency("REC_WRITTEN", rec_done_queue.pop_front());
        rec_pulse_queue.push_back(cycle);
      end

      // A record is in memory when REC_WRITTEN is set, so RING_WR must show
      // the advance no later than IRQ_STATUS shows the bit
      while (rec_pulse_queue.size() != 0 && rec_advance_queue.size() != 0) begin
        longint pulse_cycle;
        longint advance_cycle;
        pulse_cycle   = rec_pulse_queue.pop_front();
        advance_cycle = rec_advance_queue.pop_front();
        if (advance_cycle > pulse_cycle + longint'(IRQ_REGISTER_STAGES))
          fail($sformatf(
               "RING_WR advanced in cycle %0d, after IRQ_STATUS showed REC_WRITTEN in cycle %0d",
               advance_cycle,
               pulse_cycle + longint'(IRQ_REGISTER_STAGES)
               ));
      end
      if (rec_written_balance != 0) begin
        balance_age++;
        if (balance_age > 1) begin
          fail($sformatf(
               "REC_WRITTEN pulses and RING_WR advances differ by %0d", rec_written_balance));
          rec_written_balance = 0;
        end
      end else begin
        balance_age = 0;
      end
      if (reg_ring_clear) begin
        clear_cycle = cycle;
        sb_slot = '0;
      end

      // Check the free flag of this cycle's ring state against the RING_RD
      // and RING_SIZE of the cycle before, and low after reset
      if (first_cycle) begin
        if (dma_ring_free) fail("dma_ring_free high in the first cycle after reset");
      end else begin
        free_now = expected_free(ring_rd_prev, ring_size_prev, advance_queue.size());
        if (dma_ring_free != free_now)
          fail($sformatf(
               "dma_ring_free %0d, expected %0d (WR %0d, RD %0d a cycle before, size %0d, %0d taken)",
               dma_ring_free,
               free_now,
               dma_ring_wr,
               ring_rd_prev,
               ring_size_prev,
               advance_queue.size()
               ));
        if (!free_now) cov_free_low++;
        if (!free_now && expected_free(ring_rd_prev, ring_size_prev, 0)) cov_free_taken_low++;
        if (!reg_ring_clear && free_now != expected_free(
                reg_ring_rd, ring_size_prev, advance_queue.size()
            ))
          cov_free_rd_lag++;
      end
      ring_rd_prev   = reg_ring_rd;
      ring_size_prev = reg_ring_size;

      // Ring-full wait of the next record
      foreach (pending[position]) begin
        job = jobs[pending[position]];
        if (job.seg_issued[SEG_RECORD] == 0) begin
          if ((int'(job.slot) + 1) % int'(reg_ring_size) == int'(reg_ring_rd)) cov_ring_full_wait++;
          break;
        end
      end

      // Interrupt pulses
      if (dma_irq_err) begin
        if (err_queue.size() == 0) begin
          fail($sformatf(
               "DMA_ERR pulse (seq %04h kind %0d) with no error response", dma_err_seq, dma_err_kind
               ));
        end else begin
          event_entry = err_queue.pop_front();
          check_irq_latency("DMA_ERR", event_entry.cycle);
          if (dma_err_seq != event_entry.seq || dma_err_kind != event_entry.kind)
            fail($sformatf(
                 "DMA_ERR seq %04h kind %0d, expected seq %04h kind %0d",
                 dma_err_seq,
                 dma_err_kind,
                 event_entry.seq,
                 event_entry.kind
                 ));
        end
      end
      if (err_queue.size() != 0 && cycle > err_queue[0].cycle + longint'(PULSE_WINDOW)) begin
        fail($sformatf(
             "no DMA_ERR pulse for the error response of seq %04h kind %0d",
             err_queue[0].seq,
             err_queue[0].kind
             ));
        void'(err_queue.pop_front());
      end
      if (dma_irq_block_done) begin
        if (block_done_queue.size() == 0) fail("BLOCK_DONE pulse with no trailer answered");
        else check_irq_latency("BLOCK_DONE", block_done_queue.pop_front());
        cov_block_done++;
      end
      if (block_done_queue.size() != 0 && cycle > block_done_queue[0] + longint'(PULSE_WINDOW)) begin
        fail("no BLOCK_DONE pulse after a trailer response");
        void'(block_done_queue.pop_front());
      end

      // Record hand-off
      if (seq_rec_valid && dma_rec_ready) begin
        last_progress = cycle;
        job = new(
            jobs.size(),
            seq_rec_data,
            seq_rec_snap,
            seq_rec_met,
            int'(seq_rec_window),
            reg_ring_base + 64'(64 * int'(sb_slot)),
            seq_rec_snap_addr,
            seq_rec_met_addr,
            int'(sb_slot),
            seq_rec_met ? int'(seq_rec_met_beats) : 0
        );
        jobs.push_back(job);
        sb_slot = (int'(sb_slot) + 1 == int'(reg_ring_size)) ? '0 : sb_slot + 16'd1;
        pending.push_back(job.uid);
        advance_queue.push_back(job.uid);
        if (job.snap || job.met) begin
          if (!src_complete())
            fail($sformatf(
                 "record seq %04h taken while seq %04h is still being read",
                 job.seq,
                 jobs[src_uid].seq
                 ));
          src_uid         = job.uid;
          lanes_seen      = 0;
          lanes_requested = 0;
          met_seen        = '0;
        end
      end

      // Write address
      if (m_axi_awvalid && m_axi_awready) begin
        last_progress = cycle;
        beats = int'(m_axi_awlen) + 1;
        find_segment(m_axi_awaddr, uid, seg);
        if (uid < 0) begin
          fail($sformatf("burst of %0d beats at %016h matches no pending write", beats, m_axi_awaddr
               ));
          burst = '{uid: -1, seg: 0, start: 0, beats: beats, done: 0};
        end else begin
          job = jobs[uid];
          check_order(job, seg);
          if (beats > job.seg_total[seg] - job.seg_issued[seg])
            fail($sformatf(
                 "%0d-beat burst runs past the %s of seq %04h", beats, segment_name(seg), job.seq));
          if (((m_axi_awaddr + 64'(8 * beats)) & 64'hFFF) == 0 &&
              job.seg_issued[seg] + beats < job.seg_total[seg])
            cov_split_4k++;
          burst = '{uid: uid, seg: seg, start: job.seg_issued[seg], beats: beats, done: 0};
          job.seg_issued[seg] += beats;
        end
        w_queue.push_back(burst);
        b_queue.push_back(burst);
      end

      // Write data
      if (m_axi_wvalid && m_axi_wready) begin
        last_progress = cycle;
        if (w_queue.size() == 0) begin
          fail($sformatf("W beat %016h with no burst open", m_axi_wdata));
        end else begin
          burst = w_queue[0];
          index = burst.start + burst.done;
          if (burst.uid >= 0) begin
            job = jobs[burst.uid];
            if (index < job.seg_total[burst.seg]) begin
              expected = job.expected_beat(burst.seg, index);
              if (m_axi_wdata != expected)
                fail($sformatf(
                     "%s beat %0d of seq %04h: wrote %016h, expected %016h",
                     segment_name(
                         burst.seg
                     ),
                     index,
                     job.seq,
                     m_axi_wdata,
                     expected
                     ));
            end
          end
          if (m_axi_wlast != (burst.done == burst.beats - 1))
            fail($sformatf("WLAST %0d on beat %0d of %0d", m_axi_wlast, burst.done, burst.beats));
          w_queue[0].done++;
          if (w_queue[0].done == burst.beats) void'(w_queue.pop_front());
        end
      end

      // Write response
      if (m_axi_bvalid && m_axi_bready) begin
        last_progress = cycle;
        if (b_queue.size() == 0) begin
          fail("write response with no burst outstanding");
        end else begin
          burst = b_queue.pop_front();
          if (burst.uid >= 0) begin
            job = jobs[burst.uid];
            seg = burst.seg;
            job.seg_responded[seg] += burst.beats;
            if (m_axi_bresp[1]) begin
              job.seg_error[seg] = 1'b1;
              cov_err_seg[seg]++;
              err_queue.push_back('{seq: job.seq, kind: segment_kind(seg), cycle: cycle});
            end
            if (job.all_responded(seg) && job.seg_done_cycle[seg] < 0) begin
              job.seg_done_cycle[seg] = cycle;
              if (seg == SEG_RECORD) rec_done_queue.push_back(cycle);
              if (seg == SEG_SNAP_TRAILER || seg == SEG_MET_TRAILER)
                block_done_queue.push_back(cycle);
              if (seg == SEG_SNAP_TRAILER) cov_snapshots++;
              if (seg == SEG_MET_TRAILER) cov_metrics++;
              if (seg == SEG_MET_TRAILER && job.met_beats > MET_BEATS) cov_metrics_span++;
              if (seg == SEG_MET_TRAILER && job.met_beats == MET_BEATS_MAX) cov_metrics_longest++;
            end
            if (job_done(job) && !job.complete) begin
              job.complete = 1'b1;
              cov_jobs_done++;
              foreach (pending[position]) begin
                if (pending[position] == job.uid) begin
                  pending.delete(position);
                  break;
                end
              end
            end
          end
        end
      end

      // CIR and metrics reads
      if (dma_rd_req) begin
        int lag;
        lag = LANES * int'(dma_rd_row) + int'(dma_rd_lane);
        if (src_uid < 0 || !jobs[src_uid].snap)
          fail($sformatf("CIR lag %0d read with no snapshot to write", lag));
        else if (lag >= jobs[src_uid].window)
          fail($sformatf("CIR lag %0d read beyond the %0d-lag window", lag, jobs[src_uid].window));
        else if (lag != lanes_requested)
          fail($sformatf("CIR lag %0d read where lag %0d is next", lag, lanes_requested));
        lanes_requested++;
        lane_requests.push_back(lag);
      end
      if (cor_lane_valid) begin
        if (lane_requests.size() == 0) fail("CIR lane answered with no read outstanding");
        else void'(lane_requests.pop_front());
        if (src_uid >= 0) lanes_seen++;
      end
      if (dma_met_req) begin
        if (src_uid < 0 || !jobs[src_uid].met)
          fail($sformatf("metrics beat %0d read with no metrics block to write", dma_met_idx));
        else if (int'(dma_met_idx) >= jobs[src_uid].met_beats)
          fail($sformatf(
               "metrics beat %0d read past the block's %0d beats",
               dma_met_idx,
               jobs[src_uid].met_beats
               ));
        met_requests.push_back(int'(dma_met_idx));
      end
      if (chk_met_valid && met_requests.size() != 0) met_seen[met_requests.pop_front()] = 1'b1;

      if (pending.size() != 0 && cycle > last_progress + HANG_CYCLES) begin
        fail($sformatf(
             "no progress for %0d cycles with %0d records pending", HANG_CYCLES, pending.size()));
        last_progress = cycle;
      end
    end
  end

  task automatic require_cover(string name, int count);
    $display("dma tb: cover %-36s %0d", name, count);
    if (count == 0) fail($sformatf("cover point '%s' never hit", name));
  endtask

  // Check that nothing is owed and that every scoreboard cover point was hit
  task automatic final_checks();
    if (pending.size() != 0) fail($sformatf("%0d records never finished", pending.size()));
    if (w_queue.size() != 0 || b_queue.size() != 0) fail("bursts still open at the end of the run");
    if (err_queue.size() != 0 || block_done_queue.size() != 0 || rec_done_queue.size() != 0)
      fail("interrupt pulses still owed at the end of the run");
    $display(
        "dma tb: REC_WRITTEN, BLOCK_DONE and DMA_ERR pulses %0d to %0d cycles after their write response, IRQ_STATUS limit %0d, %0d measured",
        irq_latency_min, irq_latency_max, IRQ_STATUS_LIMIT, irq_latency_checks);
    require_cover("interrupt latencies measured", irq_latency_checks);
    if (advance_queue.size() != 0) fail("RING_WR still owes an advance at the end of the run");

    require_cover("records finished", cov_jobs_done);
    require_cover("snapshots finished", cov_snapshots);
    require_cover("metrics blocks finished", cov_metrics);
    require_cover("metrics blocks with span beats", cov_metrics_span);
    require_cover("metrics blocks of 144 beats", cov_metrics_longest);
    require_cover("BLOCK_DONE pulses", cov_block_done);
    require_cover("bursts split at 4 KB", cov_split_4k);
    for (int seg = 0; seg < SEGMENTS; seg++)
      require_cover({"error responses on ", segment_name(seg)}, cov_err_seg[seg]);
    require_cover("RING_WR advance after record error", cov_adv_after_err);
    require_cover("ring-full wait cycles", cov_ring_full_wait);
    require_cover("dma_ring_free low", cov_free_low);
    require_cover("dma_ring_free low for a record taken", cov_free_taken_low);
    require_cover("dma_ring_free a cycle behind RING_RD", cov_free_rd_lag);
    require_cover("records taken abandoned by reset", cov_abandoned);
    require_cover("offered in first cycle after reset, accepted in second", cov_first_cycle_accept);
    require_cover("cycles reading CIR or metrics", cov_src_checks);
    $display("dma tb: records overtaking a block of an older job: %0d", cov_record_overtake);
    $display("dma tb: longest dma_src_busy hold after the last source response: %0d cycles",
             src_hold_max);
    foreach (fail_kinds[kind])
      $display("dma tb: %0d failures of kind '%s'", fail_kinds[kind], kind);
  endtask

endmodule
