// AXI4 write slave with sparse memory

module mrm_dma_axi_mem (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          awvalid,
    output logic          awready,
    input  logic   [ 3:0] awid,
    input  logic   [63:0] awaddr,
    input  logic   [ 7:0] awlen,
    input  logic   [ 2:0] awsize,
    input  logic   [ 1:0] awburst,
    input  logic          awlock,
    input  logic   [ 3:0] awcache,
    input  logic   [ 2:0] awprot,
    input  logic          wvalid,
    output logic          wready,
    input  logic   [63:0] wdata,
    input  logic   [ 7:0] wstrb,
    input  logic          wlast,
    output logic          bvalid,
    input  logic          bready,
    output logic   [ 3:0] bid,
    output logic   [ 1:0] bresp
);

  `include "mrm_defs.vh"

  localparam int PAGE_BYTES = 4096;
  localparam int PHASE_CYCLES = 1500;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    logic [63:0] addr;
    int          beats;
  } aw_entry_t;

  typedef struct {
    longint     due;
    logic [1:0] resp;
  } b_entry_t;

  bit        [63:0] mem                  [bit [63:0]];
  int               errors = 0;
  int               bursts = 0;
  int               beats_written = 0;
  int               error_responses = 0;
  int               exokay_responses = 0;
  int               max_outstanding = 0;

  aw_entry_t        aw_queue             [$];
  b_entry_t         b_queue              [$];
  int               w_beat;
  int               outstanding;
  longint           last_due;

  // Backpressure settings, redrawn every phase
  int               aw_stall_pct;
  int               w_stall_pct;
  int               b_delay_max;
  int               err_pct;
  int               phase_left = 0;

  // Previous-cycle view for stability checks
  logic             aw_waiting;
  logic      [63:0] aw_addr_held;
  logic      [ 7:0] aw_len_held;
  logic             w_waiting;
  logic      [63:0] w_data_held;
  logic             w_last_held;

  initial begin
    if (!$value$plusargs("err_pct=%d", err_pct)) err_pct = 3;
  end

  task automatic fail(string text);
    errors++;
    if (errors <= 40) $display("%0t ERROR axi slave: %s", $time, text);
  endtask

  // Pick the response of one burst; single beats and whole records draw errors
  // more often so that trailers and records see them in a short run.
  function automatic logic [1:0] pick_response(int beats);
    int pct;
    int draw;
    pct  = (beats == 1) ? 4 * err_pct : (beats == 8) ? 2 * err_pct : err_pct;
    draw = $urandom_range(0, 999);
    if (draw < 10 * pct) return ($urandom_range(0, 1) == 0) ? MRM_RESP_SLVERR : RESP_DECERR;
    if (draw >= 960) return RESP_EXOKAY;
    return MRM_RESP_OKAY;
  endfunction

  function automatic int pick_stall();
    case ($urandom_range(
        0, 4
    ))
      0: return 0;
      1: return 20;
      2: return 50;
      3: return 80;
      default: return 95;
    endcase
  endfunction

  // Check AW fields of one burst
  task automatic check_aw();
    logic [12:0] end_offset;
    end_offset = {1'b0, awaddr[11:0]} + 13'(8 * (int'(awlen) + 1));
    if (awsize != 3'd3) fail($sformatf("AWSIZE %0d at %016h", awsize, awaddr));
    if (awburst != 2'b01) fail($sformatf("AWBURST %0d at %016h", awburst, awaddr));
    if (awlen > 8'd15) fail($sformatf("AWLEN %0d at %016h", awlen, awaddr));
    if (awaddr[2:0] != 3'd0) fail($sformatf("unaligned AWADDR %016h", awaddr));
    if (end_offset > 13'(PAGE_BYTES))
      fail($sformatf("burst at %016h of %0d beats crosses 4 KB", awaddr, int'(awlen) + 1));
    if (awid != 4'd0 || awlock != 1'b0 || awcache != 4'b0011 || awprot != 3'b000)
      fail($sformatf(
           "AW side fields id %0d lock %0d cache %0d prot %0d", awid, awlock, awcache, awprot));
  endtask

  always @(posedge clk or negedge rst_n) begin
    longint due;
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      w_beat = 0;
      outstanding = 0;
      last_due = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= 4'd0;
      bresp <= MRM_RESP_OKAY;
      aw_waiting <= 1'b0;
      w_waiting <= 1'b0;
    end else begin
      // Redraw backpressure
      if (phase_left == 0) begin
        aw_stall_pct = pick_stall();
        w_stall_pct  = pick_stall();
        b_delay_max  = ($urandom_range(0, 1) == 0) ? 3 : 40;
        phase_left   = PHASE_CYCLES;
      end else begin
        phase_left--;
      end

      // Hold address and data while stalled
      if (aw_waiting && (!awvalid || awaddr != aw_addr_held || awlen != aw_len_held))
        fail("AW changed or dropped before AWREADY");
      if (w_waiting && (!wvalid || wdata != w_data_held || wlast != w_last_held))
        fail("W changed or dropped before WREADY");
      aw_waiting <= awvalid && !awready;
      aw_addr_held <= awaddr;
      aw_len_held <= awlen;
      w_waiting <= wvalid && !wready;
      w_data_held <= wdata;
      w_last_held <= wlast;

      // Take a response
      if (bvalid && bready) begin
        b_queue.pop_front();
        outstanding--;
      end

      // Take an address
      if (awvalid && awready) begin
        check_aw();
        aw_queue.push_back('{addr: awaddr, beats: int'(awlen) + 1});
        outstanding++;
        bursts++;
        if (outstanding > MRM_AXI_MAX_OUTSTANDING)
          fail($sformatf("%0d bursts without response", outstanding));
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // Take a data beat
      if (wvalid && wready) begin
        if (aw_queue.size() == 0) begin
          fail($sformatf("W beat %016h ahead of its address", wdata));
        end else begin
          mem[aw_queue[0].addr+64'(8*w_beat)] = wdata;
          beats_written++;
          if (wstrb != 8'hFF) fail($sformatf("WSTRB %02h", wstrb));
          if (wlast != (w_beat == aw_queue[0].beats - 1))
            fail($sformatf(
                 "WLAST %0d on beat %0d of a %0d-beat burst at %016h",
                 wlast,
                 w_beat,
                 aw_queue[0].beats,
                 aw_queue[0].addr
                 ));
          w_beat++;
          if (w_beat == aw_queue[0].beats) begin
            due = cycle + longint'($urandom_range(0, b_delay_max));
            if (due > last_due) last_due = due;
            b_queue.push_back('{due: last_due, resp: pick_response(aw_queue[0].beats)});
            aw_queue.pop_front();
            w_beat = 0;
          end
        end
      end

      // Present the next response
      if (!bvalid || bready) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle) begin
          bvalid <= 1'b1;
          bresp <= b_queue[0].resp;
          bid <= 4'($urandom);
          if (b_queue[0].resp[1]) error_responses++;
          if (b_queue[0].resp == RESP_EXOKAY) exokay_responses++;
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= ($urandom_range(0, 99) >= aw_stall_pct);
      wready  <= ($urandom_range(0, 99) >= w_stall_pct);
    end
  end

endmodule
