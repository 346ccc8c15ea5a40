// Single-port RAM stimulus and scoreboard

`timescale 1ns / 1ps

module mrm_ram_sp_harness #(
    parameter string NAME         = "ram_sp",
    parameter int    DEPTH        = 256,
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

  // Late samples read the poison in both forms, except in a build with
  // SYNTHESIS defined, which simulates the synthesized logic. There the flop
  // register and the macro output latch hold the word.
`ifdef SYNTHESIS
  localparam bit Poisoned = 1'b0;
`else
  localparam bit Poisoned = 1'b1;
`endif
  localparam bit Macros = FORCE_MACROS != 0 || DEPTH * WIDTH > 4096;

  logic                 en;
  logic                 wr_en;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wr_data;
  logic [    WIDTH-1:0] rd_data;

  mrm_ram_sp #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .FORCE_MACROS(FORCE_MACROS)
  ) dut (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // Reference array
  logic [    WIDTH-1:0] model_data     [DEPTH];
  bit                   model_known    [DEPTH];
  bit                   expect_read;
  bit                   expect_known;
  logic [    WIDTH-1:0] expect_data;
  logic [AddrWidth-1:0] last_addr;
  logic [         31:0] rng;
  int                   reads;
  bit                   top_row_read;
  bit                   read_seen;
  logic [    WIDTH-1:0] held_data;
  logic [    WIDTH-1:0] last_late_data;
  bit                   last_late;
  bit                   last_write;
  bit                   held_unknown;
  int                   late_samples;
  int                   late_changes;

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

  // Check the read issued last cycle, then record this cycle
  always @(posedge clk) begin
    if (expect_read && expect_known) begin
      reads <= reads + 1;
      if (rd_data != expect_data) begin
        errors <= errors + 1;
        $display("%s: read %h, expected %h", NAME, rd_data, expect_data);
      end
    end

    // Sample late, which must not return the held word unless synthesized.
    // A write leaves the macro output unknown until the next read, so those
    // samples are not compared.
    if (Macros && last_write) begin
      held_unknown = 1'b1;
    end
    if (expect_read) begin
      held_data = rd_data;
      read_seen = 1'b1;
      last_late = 1'b0;
      held_unknown = 1'b0;
    end else if (read_seen && !held_unknown) begin
      late_samples <= late_samples + 1;
      if (Poisoned && rd_data == held_data) begin
        errors <= errors + 1;
        $display("%s: late sample returned the held word %h", NAME, held_data);
      end
      if (!Poisoned && rd_data != held_data) begin
        errors <= errors + 1;
        $display("%s: late sample %h lost the held word %h", NAME, rd_data, held_data);
      end
      if (last_late && rd_data != last_late_data) begin
        late_changes <= late_changes + 1;
      end
      last_late_data = rd_data;
      last_late = 1'b1;
    end

    expect_read  = en && !wr_en;
    last_write   = en && wr_en;
    expect_known = model_known[addr];
    expect_data  = model_data[addr];
    if (expect_read && expect_known && addr == AddrWidth'(DEPTH - 1)) begin
      top_row_read = 1'b1;
    end
    if (en && wr_en) begin
      model_data[addr]  = wr_data;
      model_known[addr] = 1'b1;
    end

    // Drive random traffic, often reading back the last address
    rng = next_random(rng);
    en <= (rng % 100) < 80;
    rng = next_random(rng);
    wr_en   <= (rng % 100) < 50;
    wr_data <= random_word();
    rng = next_random(rng);
    if (rng % 3 == 0) begin
      addr <= last_addr;
    end else begin
      rng = next_random(rng);
      addr <= AddrWidth'(rng % DEPTH);
    end
    last_addr = addr;
  end

  initial begin
    rng          = SEED;
    done         = 1'b0;
    errors       = 0;
    reads        = 0;
    top_row_read = 1'b0;
    read_seen    = 1'b0;
    last_late    = 1'b0;
    last_write   = 1'b0;
    held_unknown = 1'b0;
    late_samples = 0;
    late_changes = 0;
    expect_read  = 1'b0;
    en           = 1'b0;
    wr_en        = 1'b0;
    addr         = '0;
    last_addr    = '0;
    wr_data      = '0;
    for (int index = 0; index < DEPTH; index++) begin
      model_known[index] = 1'b0;
    end
    wait (reads >= READS);
    @(posedge clk);
    // A one-bit word can only be inverted, so its late samples never change
    complete = top_row_read && late_samples > 0 && (!Poisoned || WIDTH == 1 || late_changes > 0);
    $display("%s: %0d reads checked, last address read %0b", NAME, reads, top_row_read);
    if (Poisoned) begin
      $display("%s: %0d late samples differ from the held word, %0d changed from the last", NAME,
               late_samples, late_changes);
    end else begin
      $display("%s: %0d late samples kept the held word", NAME, late_samples);
    end
    done = 1'b1;
  end

endmodule
