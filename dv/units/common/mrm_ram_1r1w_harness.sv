// Two-port RAM stimulus and scoreboard

`timescale 1ns / 1ps

module mrm_ram_1r1w_harness #(
    parameter string NAME         = "ram_1r1w",
    parameter int    DEPTH        = 64,
    parameter int    WIDTH        = 32,
    parameter int    SEED         = 1,
    parameter int    READS        = 4000,
    parameter int    FORCE_MACROS = 0
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output logic complete
);

  localparam int AddrWidth = $clog2(DEPTH);
  localparam int ResetCycle = 3000;

  // Late samples read the poison in both forms, except in a build with
  // SYNTHESIS defined, which simulates the synthesized logic. There the flop
  // register and the macro output latch hold the word.
`ifdef SYNTHESIS
  localparam bit Poisoned = 1'b0;
`else
  localparam bit Poisoned = 1'b1;
`endif

  logic                 rst_n;
  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;

  mrm_ram_1r1w #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .FORCE_MACROS(FORCE_MACROS)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Reference array, contents undefined after reset
  logic   [    WIDTH-1:0] model_data     [DEPTH];
  bit                     model_known    [DEPTH];
  bit                     expect_read;
  bit                     expect_known;
  logic   [    WIDTH-1:0] expect_data;
  logic   [AddrWidth-1:0] next_wr_addr;
  logic   [AddrWidth-1:0] last_wr_addr;
  bit                     last_wr_en;
  logic   [         31:0] rng;
  longint                 cycle;
  int                     reads;
  int                     collisions;
  int                     follow_reads;
  int                     resets;
  bit                     read_seen;
  bit                     last_rd_en;
  logic   [    WIDTH-1:0] held_data;
  logic   [    WIDTH-1:0] last_late_data;
  bit                     last_late;
  int                     late_samples;
  int                     late_changes;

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

  function automatic logic [AddrWidth-1:0] random_addr();
    rng = next_random(rng);
    return AddrWidth'(rng % DEPTH);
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

  // Check the read issued last cycle, then record this cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (cycle > 4) begin
        resets <= resets + 1;
      end
      for (int index = 0; index < DEPTH; index++) begin
        model_known[index] = 1'b0;
      end
      expect_read = 1'b0;
    end else begin
      if (expect_read && expect_known) begin
        reads <= reads + 1;
        if (rd_data != expect_data) begin
          errors <= errors + 1;
          $display("%s: read %h, expected %h at cycle %0d", NAME, rd_data, expect_data, cycle);
        end
      end
      expect_read  = rd_en;
      expect_known = model_known[rd_addr];
      expect_data  = model_data[rd_addr];
      if (rd_en && expect_known && wr_en && wr_addr == rd_addr) begin
        collisions <= collisions + 1;
      end
      if (rd_en && expect_known && last_wr_en && rd_addr == last_wr_addr) begin
        follow_reads <= follow_reads + 1;
      end
      if (wr_en) begin
        model_data[wr_addr]  = wr_data;
        model_known[wr_addr] = 1'b1;
      end
    end
    last_wr_en   = wr_en;
    last_wr_addr = wr_addr;

    // Sample late, which must not return the held word unless synthesized.
    // A reset clears the forwarding flag of the macro form, so the held word
    // is taken again after it.
    if (!rst_n) begin
      read_seen = 1'b0;
    end else if (last_rd_en) begin
      held_data = rd_data;
      read_seen = 1'b1;
      last_late = 1'b0;
    end else if (read_seen) begin
      late_samples <= late_samples + 1;
      if (Poisoned && rd_data == held_data) begin
        errors <= errors + 1;
        $display("%s: late sample returned the held word %h at cycle %0d", NAME, held_data, cycle);
      end
      if (!Poisoned && rd_data != held_data) begin
        errors <= errors + 1;
        $display("%s: late sample %h lost the held word %h at cycle %0d", NAME, rd_data, held_data,
                 cycle);
      end
      if (last_late && rd_data != last_late_data) begin
        late_changes <= late_changes + 1;
      end
      last_late_data = rd_data;
      last_late = 1'b1;
    end
    last_rd_en = rd_en;

    // Drive random traffic, often on the address written now or last cycle
    rng = next_random(rng);
    wr_en <= (rng % 100) < 60;
    next_wr_addr = random_addr();
    wr_addr <= next_wr_addr;
    wr_data <= random_word();
    rng = next_random(rng);
    rd_en <= (rng % 100) < 70;
    rng = next_random(rng);
    case (rng % 4)
      0: rd_addr <= next_wr_addr;
      1: rd_addr <= wr_addr;
      default: rd_addr <= random_addr();
    endcase
  end

  initial begin
    done         = 1'b0;
    errors       = 0;
    cycle        = 0;
    reads        = 0;
    collisions   = 0;
    follow_reads = 0;
    resets       = 0;
    read_seen    = 1'b0;
    last_rd_en   = 1'b0;
    last_late    = 1'b0;
    late_samples = 0;
    late_changes = 0;
    last_wr_addr = '0;
    last_wr_en   = 1'b0;
    wr_en        = 1'b0;
    rd_en        = 1'b0;
    wr_addr      = '0;
    rd_addr      = '0;
    wr_data      = '0;
    wait (reads >= READS && cycle > ResetCycle + 100);
    @(posedge clk);
    // A one-bit word can only be inverted, so its late samples never change
    complete = collisions > 0 && follow_reads > 0 && resets > 0 && late_samples > 0 &&
        (!Poisoned || WIDTH == 1 || late_changes > 0);
    $display(
        "%s: %0d reads checked, %0d same-edge collisions, %0d reads after write, %0d reset cycles",
        NAME, reads, collisions, follow_reads, resets);
    if (Poisoned) begin
      $display("%s: %0d late samples differ from the held word, %0d changed from the last", NAME,
               late_samples, late_changes);
    end else begin
      $display("%s: %0d late samples kept the held word", NAME, late_samples);
    end
    done = 1'b1;
  end

endmodule
