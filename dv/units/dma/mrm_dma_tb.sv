// DMA unit testbench

module mrm_dma_tb #(
    parameter int LANES = 128,
    parameter int WMAX  = 1024
);

  import mrm_dma_tb_pkg::*;

  `include "mrm_defs.vh"

  localparam int ROWS = WMAX / LANES;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LANE_W = $clog2(LANES);
  localparam int RESET_HOLD = 5;
  localparam int MAX_FAIL_LINES = 40;
  localparam logic [63:0] RING_REGION = 64'hC000_0000_0000_0000;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_sync_n = 1'b1;
  logic   rst_async_n = 1'b1;
  logic   power_on_n = 1'b1;
  logic   reset_request = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  assign rst_n = rst_sync_n & rst_async_n & power_on_n;

  // Give the flops a reset edge before the first clock; a reset that is low
  // from time zero has no edge and leaves them at their random start values
  initial begin
    #0.2 power_on_n = 1'b0;
    #1.5 power_on_n = 1'b1;
  end

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Assert reset in mid-cycle, away from any clock edge
  always @(negedge clk) rst_async_n <= !reset_request;

  // DUT ports
  logic                 seq_rec_valid = 1'b0;
  logic                 dma_rec_ready;
  logic [MRM_REC_W-1:0] seq_rec_data = '0;
  logic                 seq_rec_snap = 1'b0;
  logic                 seq_rec_met = 1'b0;
  logic [          4:0] seq_rec_met_beats = '0;
  logic [         10:0] seq_rec_window = '0;
  logic [         63:0] seq_rec_snap_addr = '0;
  logic [         63:0] seq_rec_met_addr = '0;
  logic [         63:0] reg_ring_base = '0;
  logic [         15:0] reg_ring_size = 16'd2;
  logic [         15:0] reg_ring_rd = '0;
  logic                 reg_ring_clear = 1'b0;
  logic [         15:0] dma_ring_wr;
  logic                 dma_ring_free;
  logic                 dma_rd_req;
  logic [    ROW_W-1:0] dma_rd_row;
  logic [   LANE_W-1:0] dma_rd_lane;
  logic                 cor_lane_valid;
  logic [         25:0] cor_lane_i;
  logic [         25:0] cor_lane_q;
  logic                 dma_met_req;
  logic [          7:0] dma_met_idx;
  logic                 chk_met_valid;
  logic [         63:0] chk_met_data;
  logic                 dma_irq_rec_written;
  logic                 dma_irq_block_done;
  logic                 dma_irq_err;
  logic [         15:0] dma_err_seq;
  logic [          1:0] dma_err_kind;
  logic                 dma_busy;
  logic                 dma_src_busy;
  logic                 m_axi_awvalid;
  logic                 m_axi_awready;
  logic [          3:0] m_axi_awid;
  logic [         63:0] m_axi_awaddr;
  logic [          7:0] m_axi_awlen;
  logic [          2:0] m_axi_awsize;
  logic [          1:0] m_axi_awburst;
  logic                 m_axi_awlock;
  logic [          3:0] m_axi_awcache;
  logic [          2:0] m_axi_awprot;
  logic                 m_axi_wvalid;
  logic                 m_axi_wready;
  logic [         63:0] m_axi_wdata;
  logic [          7:0] m_axi_wstrb;
  logic                 m_axi_wlast;
  logic                 m_axi_bvalid;
  logic                 m_axi_bready;
  logic [          3:0] m_axi_bid;
  logic [          1:0] m_axi_bresp;

  mrm_dma #(
      .LANES(LANES),
      .WMAX (WMAX)
  ) u_dma (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_rec_valid      (seq_rec_valid),
      .dma_rec_ready      (dma_rec_ready),
      .seq_rec_data       (seq_rec_data),
      .seq_rec_snap       (seq_rec_snap),
      .seq_rec_met        (seq_rec_met),
      .seq_rec_met_beats  (seq_rec_met_beats),
      .seq_rec_window     (seq_rec_window),
      .seq_rec_snap_addr  (seq_rec_snap_addr),
      .seq_rec_met_addr   (seq_rec_met_addr),
      .reg_ring_base      (reg_ring_base),
      .reg_ring_size      (reg_ring_size),
      .reg_ring_rd        (reg_ring_rd),
      .reg_ring_clear     (reg_ring_clear),
      .dma_ring_wr        (dma_ring_wr),
      .dma_ring_free      (dma_ring_free),
      .dma_rd_req         (dma_rd_req),
      .dma_rd_row         (dma_rd_row),
      .dma_rd_lane        (dma_rd_lane),
      .cor_lane_valid     (cor_lane_valid),
      .cor_lane_i         (cor_lane_i),
      .cor_lane_q         (cor_lane_q),
      .dma_met_req        (dma_met_req),
      .dma_met_idx        (dma_met_idx),
      .chk_met_valid      (chk_met_valid),
      .chk_met_data       (chk_met_data),
      .dma_irq_rec_written(dma_irq_rec_written),
      .dma_irq_block_done (dma_irq_block_done),
      .dma_irq_err        (dma_irq_err),
      .dma_err_seq        (dma_err_seq),
      .dma_err_kind       (dma_err_kind),
      .dma_busy           (dma_busy),
      .dma_src_busy       (dma_src_busy),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awlock       (m_axi_awlock),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp)
  );

  mrm_dma_src_stub #(
      .LANES(LANES),
      .ROW_W(ROW_W)
  ) u_stub (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_rec_valid (seq_rec_valid),
      .dma_rec_ready (dma_rec_ready),
      .seq_rec_snap  (seq_rec_snap),
      .seq_rec_met   (seq_rec_met),
      .seq_rec_data  (seq_rec_data),
      .dma_rd_req    (dma_rd_req),
      .dma_rd_row    (dma_rd_row),
      .dma_rd_lane   (dma_rd_lane),
      .cor_lane_valid(cor_lane_valid),
      .cor_lane_i    (cor_lane_i),
      .cor_lane_q    (cor_lane_q),
      .dma_met_req   (dma_met_req),
      .dma_met_idx   (dma_met_idx),
      .chk_met_valid (chk_met_valid),
      .chk_met_data  (chk_met_data)
  );

  mrm_dma_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  mrm_dma_scoreboard #(
      .LANES(LANES),
      .WMAX (WMAX)
  ) u_score (
      .clk                (clk),
      .rst_n              (rst_n),
      .cycle              (cycle),
      .seq_rec_valid      (seq_rec_valid),
      .dma_rec_ready      (dma_rec_ready),
      .seq_rec_data       (seq_rec_data),
      .seq_rec_snap       (seq_rec_snap),
      .seq_rec_met        (seq_rec_met),
      .seq_rec_met_beats  (seq_rec_met_beats),
      .seq_rec_window     (seq_rec_window),
      .seq_rec_snap_addr  (seq_rec_snap_addr),
      .seq_rec_met_addr   (seq_rec_met_addr),
      .reg_ring_base      (reg_ring_base),
      .reg_ring_size      (reg_ring_size),
      .reg_ring_rd        (reg_ring_rd),
      .reg_ring_clear     (reg_ring_clear),
      .dma_ring_wr        (dma_ring_wr),
      .dma_ring_free      (dma_ring_free),
      .dma_rd_req         (dma_rd_req),
      .dma_rd_row         (dma_rd_row),
      .dma_rd_lane        (dma_rd_lane),
      .cor_lane_valid     (cor_lane_valid),
      .dma_met_req        (dma_met_req),
      .dma_met_idx        (dma_met_idx),
      .chk_met_valid      (chk_met_valid),
      .dma_irq_rec_written(dma_irq_rec_written),
      .dma_irq_block_done (dma_irq_block_done),
      .dma_irq_err        (dma_irq_err),
      .dma_err_seq        (dma_err_seq),
      .dma_err_kind       (dma_err_kind),
      .dma_busy           (dma_busy),
      .dma_src_busy       (dma_src_busy),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bresp        (m_axi_bresp)
  );

  // Run settings
  int unsigned record_target;
  int unsigned reset_count;
  longint max_cycles;

  initial begin
    if (!$value$plusargs("records=%d", record_target)) record_target = 300;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 2;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    @(posedge clk);
    $display(
        "dma tb: LANES %0d WMAX %0d, %0d records, %0d resets in mid-burst, cor latency %0d, met latency %0d",
        LANES, WMAX, record_target, reset_count, u_stub.cor_latency, u_stub.met_latency);
  end

  // Host model: record source, ring reader, ring set-up and reset

  typedef enum int {
    HOST_RUN,
    HOST_DRAIN,
    HOST_FINISH,
    HOST_DONE
  } host_state_t;

  typedef struct {
    logic [511:0] data;
    logic [15:0]  slot;
    logic [63:0]  base;
  } ring_entry_t;

  host_state_t        host_state = HOST_RUN;
  int                 host_errors = 0;
  int                 reset_hold = RESET_HOLD;
  logic        [15:0] next_seq;
  int unsigned        accepted = 0;
  int unsigned        offer_index = 0;
  int unsigned        accepted_since_clear = 0;
  int unsigned        advanced_since_clear = 0;
  int                 offer_gap = 0;
  bit                 src_wait = 1'b0;
  longint             src_accept_cycle = 0;
  bit                 plan_blocks = 1'b0;
  bit                 planned = 1'b0;
  logic        [15:0] host_slot = '0;
  logic        [15:0] host_wr_seen = '0;
  ring_entry_t        ring_queue               [$];
  int                 sw_delay = 0;
  int                 sw_mode = 0;
  int unsigned        sw_reads = 0;
  int unsigned        next_reconfig;
  int                 drain_quiet = 0;
  int unsigned        resets_done = 0;
  int unsigned        ring_clears = 0;
  int                 clear_settle = 0;

  initial begin
    next_seq = 16'($urandom);
    next_reconfig = $urandom_range(30, 70);
  end

  task automatic host_fail(string text);
    host_errors++;
    if (host_errors <= MAX_FAIL_LINES) $display("%0t ERROR host: %s", $time, text);
  endtask

  // Place a block so that it often runs over a 4 KB line, and now and then
  // over a 4 GB line so that the carry into bit 32 is used
  function automatic logic [63:0] block_address(int unsigned index, int region);
    logic [63:0] page_base;
    page_base = (64'd1 << 44) + (64'(region) << 40) + (64'(index) << 16);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4, 5: return page_base + 64'd4096 - 64'(8 * $urandom_range(1, 40));
      6, 7: return page_base + 64'(8 * $urandom_range(0, 511));
      default: return (64'(region) << 56) + (64'(index + 1) << 32) - 64'(8 * $urandom_range(1, 40));
    endcase
  endfunction

  task automatic offer_record(bit blocks);
    logic [511:0] data;
    logic [7:0] status;
    bit snap;
    bit met;
    int window;
    for (int word = 0; word < 16; word++) data[32*word+:32] = $urandom;
    data[15:0] = next_seq;
    next_seq = next_seq + 16'd1;
    snap = 1'b0;
    met = 1'b0;
    if (blocks) begin
      status = ($urandom_range(0, 3) == 0) ? MRM_ST_NO_PATH : MRM_ST_OK;
      case ($urandom_range(
          0, 3
      ))
        0: snap = 1'b1;
        1: met = 1'b1;
        default: begin
          snap = 1'b1;
          met  = 1'b1;
        end
      endcase
    end else begin
      status = 8'($urandom_range(0, 7));
    end
    data[23:16] = status;
    window = LANES * $urandom_range(2, ROWS);
    seq_rec_data <= data;
    seq_rec_snap <= snap;
    seq_rec_met <= met;
    // Span beats after the 128, from none to the most
    case ($urandom_range(0, 3))
      0: seq_rec_met_beats <= 5'd0;
      1: seq_rec_met_beats <= 5'(MET_SPAN_BEATS_MAX);
      default: seq_rec_met_beats <= 5'($urandom_range(2, MET_SPAN_BEATS_MAX));
    endcase
    seq_rec_window <= snap ? 11'(window) : 11'($urandom);
    seq_rec_snap_addr <= snap ? block_address(offer_index, 1) : {$urandom, $urandom};
    seq_rec_met_addr <= met ? block_address(offer_index, 2) : {$urandom, $urandom};
    seq_rec_valid <= 1'b1;
    offer_index++;
  endtask

  function automatic int pick_sw_delay();
    case (sw_mode)
      0: return $urandom_range(0, 3);
      1: return $urandom_range(20, 250);
      default:
      return ($urandom_range(0, 7) == 0) ? $urandom_range(1500, 4000) : $urandom_range(0, 3);
    endcase
  endfunction

  task automatic host_clear_state();
    seq_rec_valid <= 1'b0;
    reg_ring_clear <= 1'b0;
    reg_ring_rd <= '0;
    reg_ring_size <= 16'd2;
    reg_ring_base <= '0;
    host_slot = '0;
    host_wr_seen = '0;
    ring_queue.delete();
    accepted_since_clear = 0;
    advanced_since_clear = 0;
    src_wait = 1'b0;
    planned = 1'b0;
    sw_delay = 0;
    drain_quiet = 0;
  endtask

  always @(posedge clk) begin
    logic [63:0] address;
    logic [63:0] stored;
    logic [15:0] ring_size;
    logic [63:0] ring_offset;
    ring_entry_t entry;
    if (reset_hold > 0) begin
      // Hold reset, then offer a record in the first cycle after it
      reset_hold--;
      host_clear_state();
      rst_sync_n <= 1'b0;
      if (reset_hold == 0) begin
        rst_sync_n <= 1'b1;
        if (host_state == HOST_RUN) begin
          offer_record(1'b1);
        end
      end
    end else if (!rst_n) begin
      reset_request <= 1'b0;
      rst_sync_n <= 1'b0;
      reset_hold = RESET_HOLD - 1 + $urandom_range(0, 3);
      resets_done++;
      host_clear_state();
      $display("%0t dma tb: reset asserted in mid-burst after %0d records", $time, accepted);
    end else begin
      reg_ring_clear <= 1'b0;

      // Record hand-off
      if (seq_rec_valid && dma_rec_ready) begin
        seq_rec_valid <= 1'b0;
        ring_queue.push_back('{data: seq_rec_data, slot: host_slot, base: reg_ring_base});
        host_slot = (host_slot + 16'd1 == reg_ring_size) ? 16'd0 : host_slot + 16'd1;
        accepted++;
        accepted_since_clear++;
        if (seq_rec_snap || seq_rec_met) begin
          src_wait = 1'b1;
          src_accept_cycle = cycle;
        end
        offer_gap = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 60);
        if (accepted % 25 == 0)
          $display(
              "%0t dma tb: %0d of %0d records taken, %0d read back from the ring",
              $time,
              accepted,
              record_target,
              sw_reads
          );
      end

      // The CIR and metrics are free once the DMA says so
      if (src_wait && cycle >= src_accept_cycle + 2 && !dma_src_busy) src_wait = 1'b0;

      // Offer the next record; a record without blocks may pass a job that
      // still waits for the CIR, as an INVALID record would
      if (host_state == HOST_RUN && !(seq_rec_valid && !dma_rec_ready) &&
          accepted < record_target && accepted < next_reconfig) begin
        if (offer_gap > 0) begin
          offer_gap--;
        end else begin
          if (!planned) begin
            plan_blocks = ($urandom_range(0, 99) < 60);
            planned = 1'b1;
          end
          if (plan_blocks && !src_wait) begin
            offer_record(1'b1);
            planned = 1'b0;
          end else if (!plan_blocks) begin
            offer_record(1'b0);
            planned = 1'b0;
          end else if ($urandom_range(0, 199) == 0) begin
            offer_record(1'b0);
          end
        end
      end

      // Software reads the ring behind the DMA; the clear reaches RING_WR a
      // cycle after the pulse, so the index is ignored until then
      if (clear_settle > 0) begin
        clear_settle--;
      end else if (dma_ring_wr != host_wr_seen) begin
        advanced_since_clear++;
        host_wr_seen = dma_ring_wr;
      end
      if (sw_delay > 0 || clear_settle > 0) begin
        if (sw_delay > 0) sw_delay--;
      end else if (reg_ring_rd != dma_ring_wr) begin
        if (ring_queue.size() == 0) begin
          host_fail($sformatf(
                    "RING_WR is %0d but no record is due at slot %0d", dma_ring_wr, reg_ring_rd));
        end else begin
          entry = ring_queue.pop_front();
          if (entry.slot != reg_ring_rd)
            host_fail($sformatf(
                      "record seq %04h belongs in slot %0d, software reads slot %0d",
                      entry.data[15:0],
                      entry.slot,
                      reg_ring_rd
                      ));
          for (int beat = 0; beat < REC_BEATS; beat++) begin
            address = entry.base + 64'(64 * int'(reg_ring_rd)) + 64'(8 * beat);
            stored  = u_mem.mem.exists(address) ? u_mem.mem[address] : 64'hDEAD_0000_DEAD_0000;
            if (stored != entry.data[64*beat+:64])
              host_fail($sformatf(
                        "slot %0d beat %0d holds %016h, record seq %04h has %016h",
                        reg_ring_rd,
                        beat,
                        stored,
                        entry.data[15:0],
                        entry.data[64*beat+:64]
                        ));
          end
        end
        reg_ring_rd <= (reg_ring_rd + 16'd1 == reg_ring_size) ? 16'd0 : reg_ring_rd + 16'd1;
        sw_reads++;
        if (sw_reads % 20 == 0) sw_mode = $urandom_range(0, 2);
        sw_delay = pick_sw_delay();
      end

      // Ring set-up while the DMA is idle
      case (host_state)
        HOST_RUN: begin
          if (accepted >= next_reconfig && !seq_rec_valid) begin
            host_state <= HOST_DRAIN;
            drain_quiet = 0;
          end else if (accepted >= record_target && !seq_rec_valid) begin
            host_state <= HOST_FINISH;
            drain_quiet = 0;
          end
        end
        HOST_DRAIN, HOST_FINISH: begin
          if (!seq_rec_valid && !dma_busy && !dma_src_busy &&
              advanced_since_clear == accepted_since_clear)
            drain_quiet++;
          else drain_quiet = 0;
          if (drain_quiet >= 8 && host_state == HOST_FINISH && reg_ring_rd == dma_ring_wr) begin
            host_state <= HOST_DONE;
          end else if (drain_quiet >= 8 && host_state == HOST_DRAIN) begin
            ring_size   = 16'($urandom_range(2, 9));
            ring_offset = 64'(64 * $urandom_range(0, 1 << 20));

            // Place every other ring across a 2^52 boundary, where the slot
            // address carries into the top slice of its sum
            if (ring_clears % 2 == 1) ring_offset = (64'd1 << 52) - 64'(64 * (ring_size / 2));
            reg_ring_clear <= 1'b1;
            reg_ring_size <= ring_size;
            reg_ring_base <= RING_REGION + ring_offset;
            reg_ring_rd <= '0;
            host_slot = '0;
            host_wr_seen = '0;
            ring_queue.delete();
            accepted_since_clear = 0;
            advanced_since_clear = 0;
            ring_clears++;
            clear_settle  = 2;
            next_reconfig = accepted + $urandom_range(30, 70);
            host_state <= HOST_RUN;
            $display("%0t dma tb: ring cleared after %0d records", $time, accepted);
          end
        end
        default: ;
      endcase

      // Reset in mid-burst at set points of the run
      if (resets_done < reset_count && !reset_request && host_state == HOST_RUN &&
          accepted >= (resets_done + 1) * record_target / (reset_count + 1) &&
          (m_axi_awvalid || (m_axi_wvalid && !m_axi_wlast)))
        reset_request <= 1'b1;
    end
  end

  // Snapshot throughput. Once a snapshot block has sent its first beat, the
  // fetch must keep the burst engine fed whenever W is ready and beats remain
  // to be read, as long as the lane answer comes within the correlator's
  // three cycles.
  localparam int CORR_LANE_LATENCY = 3;

  int unsigned snap_beats = 0;
  int unsigned snap_starved = 0;
  bit          snap_streaming = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || u_dma.state_q != u_dma.ST_SNAP) begin
      snap_streaming = 1'b0;
    end else begin
      if (snap_streaming && u_dma.burst.w_active_q && m_axi_wready && !u_dma.beat_valid &&
          u_dma.fetch.beats_left_q != 0)
        snap_starved++;
      if (u_dma.beat_valid && u_dma.beat_ready) begin
        snap_streaming = 1'b1;
        snap_beats++;
      end
    end
  end

  // End of run

  task automatic require_cover(string name, int count);
    $display("dma tb: cover %-36s %0d", name, count);
    if (count == 0) host_fail($sformatf("cover point '%s' never hit", name));
  endtask

  // Check that the blocks of every finished job are still in memory; their
  // addresses are unique to the job, unlike ring slots
  task automatic check_memory();
    dma_job job;
    logic [63:0] address;
    logic [63:0] stored;
    logic [63:0] expected;
    int checked_beats;
    checked_beats = 0;
    foreach (u_score.jobs[position]) begin
      job = u_score.jobs[position];
      if (!job.complete) continue;
      for (int seg = SEG_SNAP; seg < SEGMENTS; seg++) begin
        for (int beat = 0; beat < job.seg_total[seg]; beat++) begin
          address  = job.seg_base[seg] + 64'(8 * beat);
          stored   = u_mem.mem.exists(address) ? u_mem.mem[address] : 64'hDEAD_0000_DEAD_0000;
          expected = job.expected_beat(seg, beat);
          if (stored != expected)
            host_fail($sformatf(
                      "memory at %016h holds %016h, %s beat %0d of seq %04h is %016h",
                      address,
                      stored,
                      segment_name(
                          seg
                      ),
                      beat,
                      job.seq,
                      expected
                      ));
          checked_beats++;
        end
      end
    end
    $display("dma tb: %0d block beats compared in memory", checked_beats);
  endtask

  initial begin
    int total;
    fork
      wait (host_state == HOST_DONE);
      begin
        wait (cycle >= max_cycles);
        host_fail($sformatf("run did not finish in %0d cycles", max_cycles));
      end
    join_any
    repeat (20) @(posedge clk);
    check_memory();
    u_score.final_checks();
    require_cover("records read back by software", sw_reads);
    require_cover("ring clears", ring_clears);
    require_cover("resets in mid-burst", resets_done);
    require_cover("CIR lanes answered", u_stub.dma_responses);
    require_cover("snapshot beats streamed", snap_beats);
    $display("dma tb: %0d snapshot beats, %0d cycles with W ready and the fetch empty", snap_beats,
             snap_starved);
    if (u_stub.cor_latency <= CORR_LANE_LATENCY && snap_starved != 0)
      host_fail($sformatf(
                "snapshot starved for %0d cycles at a lane latency of %0d",
                snap_starved,
                u_stub.cor_latency
                ));
    require_cover("EXOKAY responses", u_mem.exokay_responses);
    $display("dma tb: most bursts without response: %0d", u_mem.max_outstanding);
    $display("dma tb: %0d bursts, %0d beats, %0d error responses", u_mem.bursts,
             u_mem.beats_written, u_mem.error_responses);
    total = u_score.errors + host_errors + u_mem.errors;
    $display("dma tb: %0d records taken, %0d finished, %0d cycles, %0d errors", accepted,
             u_score.cov_jobs_done, cycle, total);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
