// RAM wrapper form testbench

`timescale 1ns / 1ps

package mrm_ram_form_pkg;
  int tiles_seen[string];
endpackage

// Record every macro tiling by port count and size
module mrm_ram_form_probe #(
    parameter int TWO_PORT = 1,
    parameter int DEPTH    = 64,
    parameter int WIDTH    = 32
);

  initial begin
    string key;
    key = $sformatf("%0d %0d %0d", TWO_PORT, DEPTH, WIDTH);
    if (mrm_ram_form_pkg::tiles_seen.exists(key)) begin
      mrm_ram_form_pkg::tiles_seen[key]++;
    end else begin
      mrm_ram_form_pkg::tiles_seen[key] = 1;
    end
    $display("ram_form: macro tiles at %m");
  end

endmodule

bind mrm_ram_tiles mrm_ram_form_probe #(
    .TWO_PORT(TWO_PORT),
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH)
) form_probe ();

module mrm_ram_form_tb;

  // Sizes around the 4,096-bit flop limit, with and without FORCE_MACROS
  localparam int FlopLimit = 4096;
  localparam int Cases = 6;
  localparam int Depth[Cases] = '{16, 64, 64, 16, 256, 32};
  localparam int Width[Cases] = '{24, 64, 65, 20, 32, 128};
  localparam int Force[Cases] = '{0, 0, 0, 1, 1, 1};

  localparam int AddrWidth = 8;
  localparam int DataWidth = 128;
  localparam int LateCycles = 4;

  logic                 clk;
  logic                 rst_n;
  int                   errors;
  logic                 wr_en;
  logic                 rd_en;
  logic [AddrWidth-1:0] addr;
  logic [DataWidth-1:0] wr_data;
  logic [DataWidth-1:0] two_port_word   [Cases];
  logic [DataWidth-1:0] single_port_word[Cases];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  genvar index;
  generate
    for (index = 0; index < Cases; index = index + 1) begin : g_case
      wire [Width[index]-1:0] two_port_data;
      wire [Width[index]-1:0] single_port_data;

      mrm_ram_1r1w #(
          .DEPTH       (Depth[index]),
          .WIDTH       (Width[index]),
          .FORCE_MACROS(Force[index])
      ) two_port (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (wr_en),
          .wr_addr(addr[$clog2(Depth[index])-1:0]),
          .wr_data(wr_data[Width[index]-1:0]),
          .rd_en  (rd_en),
          .rd_addr(addr[$clog2(Depth[index])-1:0]),
          .rd_data(two_port_data)
      );

      mrm_ram_sp #(
          .DEPTH       (Depth[index]),
          .WIDTH       (Width[index]),
          .FORCE_MACROS(Force[index])
      ) single_port (
          .clk    (clk),
          .en     (wr_en || rd_en),
          .wr_en  (wr_en),
          .addr   (addr[$clog2(Depth[index])-1:0]),
          .wr_data(wr_data[Width[index]-1:0]),
          .rd_data(single_port_data)
      );

      assign two_port_word[index]    = DataWidth'(two_port_data);
      assign single_port_word[index] = DataWidth'(single_port_data);
    end
  endgenerate

  // Compare each instance's form with the sizing rule
  task automatic check_form(input int two_port, input int depth, input int width,
                            input int force_macros);
    string key;
    string kind;
    int    expected;
    int    found;
    key = $sformatf("%0d %0d %0d", two_port, depth, width);
    kind = (two_port != 0) ? "1r1w" : "sp";
    expected = (force_macros != 0 || depth * width > FlopLimit) ? 1 : 0;
    found = mrm_ram_form_pkg::tiles_seen.exists(key) ? mrm_ram_form_pkg::tiles_seen[key] : 0;
    $display("ram_form: %s %0d x %0d, FORCE_MACROS %0d: %0d macro tilings, expected %0d", kind,
             depth, width, force_macros, found, expected);
    if (found != expected) errors++;
  endtask

  // Compare each instance's read data with the word written
  task automatic check_read(input string cycle, input bit late, input logic [DataWidth-1:0] word);
    logic [DataWidth-1:0] expected;
    for (int item = 0; item < Cases; item++) begin
      expected = word & ((DataWidth'(1) << Width[item]) - 1);
      if ((two_port_word[item] == expected) == late) begin
        errors++;
        $display("ram_form: 1r1w %0d x %0d, FORCE_MACROS %0d: %s read data %h, written %h",
                 Depth[item], Width[item], Force[item], cycle, two_port_word[item], expected);
      end
      if ((single_port_word[item] == expected) == late) begin
        errors++;
        $display("ram_form: sp %0d x %0d, FORCE_MACROS %0d: %s read data %h, written %h",
                 Depth[item], Width[item], Force[item], cycle, single_port_word[item], expected);
      end
    end
  endtask

  initial begin
    logic [DataWidth-1:0] word;
    errors  = 0;
    rst_n   = 1'b0;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    addr    = '0;
    wr_data = '0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Write one word, let the write stage drain, then read it back
    word = {$urandom, $urandom, $urandom, $urandom} | 1;
    #0.3 wr_en = 1'b1;
    addr    = AddrWidth'(5);
    wr_data = word;
    @(posedge clk);
    #0.3 wr_en = 1'b0;
    repeat (2) @(posedge clk);
    #0.3 rd_en = 1'b1;
    @(posedge clk);
    #0.3 rd_en = 1'b0;

    // Take the word in its valid cycle, and never after it, in either form
    check_read("valid-cycle", 1'b0, word);
    for (int cycle = 0; cycle < LateCycles; cycle++) begin
      @(posedge clk);
      #0.3 check_read($sformatf("late cycle %0d", cycle + 1), 1'b1, word);
    end
    $display("ram_form: read data checked in its valid cycle and %0d late cycles", LateCycles);

    for (int item = 0; item < Cases; item++) begin
      check_form(1, Depth[item], Width[item], Force[item]);
      check_form(0, Depth[item], Width[item], Force[item]);
    end

    $display("%0d errors", errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
