// FIFO stimulus and scoreboard

`timescale 1ns / 1ps

module mrm_fifo_harness #(
    parameter string NAME  = "fifo",
    parameter int    DEPTH = 16,
    parameter int    WIDTH = 32,
    parameter int    SEED  = 1,
    parameter int    BEATS = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output logic complete
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int VisibleLatency = (DEPTH * WIDTH <= 4096) ? 1 : 2;
  localparam int ResetCycle = 2000;

  logic                  rst_n;
  logic                  flush;
  logic                  in_valid;
  logic                  in_ready;
  logic [     WIDTH-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  mrm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Reference queue with the cycle of each push
  logic   [WIDTH-1:0] model_data   [$];
  longint             model_cycle  [$];
  longint             cycle;
  bit                 model_active;
  logic   [     31:0] rng;
  int                 in_percent;
  int                 out_percent;
  int                 pops;
  int                 full_seen;
  int                 stalls_seen;
  int                 flushes;
  int                 resets;

  function automatic logic [31:0] next_random(input logic [31:0] state);
    logic [31:0] value;
    value = state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      rng  = next_random(rng);
      word = (word << 32) | WIDTH'(rng);
    end
    return word;
  endfunction

  // Reset at start and once in mid-traffic
  initial begin
    rng   = SEED;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (ResetCycle) @(posedge clk);
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
  end

  // Check outputs against the queue, then drive the next cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // Skip the first edge, which still sees the random initial state
      if (cycle > 0 && (in_ready || out_valid)) begin
        errors <= errors + 1;
        $display("%s: handshake open in reset at cycle %0d", NAME, cycle);
      end
      if (model_active) begin
        resets <= resets + 1;
      end
      model_data.delete();
      model_cycle.delete();
      model_active <= 1'b0;
    end else begin
      if (count != model_data.size()) begin
        errors <= errors + 1;
        $display("%s: count %0d, expected %0d at cycle %0d", NAME, count, model_data.size(), cycle);
      end
      if (in_ready != (model_active && model_data.size() < DEPTH && !flush)) begin
        errors <= errors + 1;
        $display("%s: in_ready %0b wrong at cycle %0d", NAME, in_ready, cycle);
      end
      if (out_valid != (model_data.size() > 0 && cycle - model_cycle[0] >= VisibleLatency)) begin
        errors <= errors + 1;
        $display("%s: out_valid %0b wrong at cycle %0d", NAME, out_valid, cycle);
      end
      if (model_data.size() == DEPTH) begin
        full_seen <= full_seen + 1;
      end
      if (out_valid && !out_ready) begin
        stalls_seen <= stalls_seen + 1;
      end
      if (out_valid && out_ready && model_data.size() > 0) begin
        if (out_data != model_data[0]) begin
          errors <= errors + 1;
          $display("%s: popped %h, expected %h at cycle %0d", NAME, out_data, model_data[0], cycle);
        end
        void'(model_data.pop_front());
        void'(model_cycle.pop_front());
        pops <= pops + 1;
      end
      if (in_valid && in_ready) begin
        model_data.push_back(in_data);
        model_cycle.push_back(cycle);
      end
      if (flush) begin
        model_data.delete();
        model_cycle.delete();
        flushes <= flushes + 1;
      end
      model_active <= 1'b1;
    end

    // Change traffic mix every 256 cycles
    if (cycle % 256 == 0) begin
      rng = next_random(rng);
      case (rng % 4)
        0: begin
          in_percent  = 50;
          out_percent = 50;
        end
        1: begin
          in_percent  = 90;
          out_percent = 20;
        end
        2: begin
          in_percent  = 20;
          out_percent = 90;
        end
        default: begin
          in_percent  = 100;
          out_percent = 100;
        end
      endcase
    end

    // Hold an offered beat until it is taken
    if (!in_valid || in_ready) begin
      rng = next_random(rng);
      in_valid <= (rng % 100) < in_percent;
      in_data  <= random_word();
    end
    rng = next_random(rng);
    out_ready <= (rng % 100) < out_percent;
    rng = next_random(rng);
    flush <= (rng % 700) == 0;
  end

  initial begin
    done        = 1'b0;
    errors      = 0;
    cycle       = 0;
    pops        = 0;
    full_seen   = 0;
    stalls_seen = 0;
    flushes     = 0;
    resets      = 0;
    in_percent  = 50;
    out_percent = 50;
    in_valid    = 1'b0;
    in_data     = '0;
    out_ready   = 1'b0;
    flush       = 1'b0;
    wait (pops >= BEATS);
    @(posedge clk);
    complete = full_seen > 0 && stalls_seen > 0 && flushes > 0 && resets > 0;
    $display("%s: %0d pops checked, full %0d cycles, %0d stalls, %0d flushes, %0d resets", NAME,
             pops, full_seen, stalls_seen, flushes, resets);
    done = 1'b1;
  end

endmodule
