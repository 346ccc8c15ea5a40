// Common wrappers testbench

`timescale 1ns / 1ps

module mrm_common_tb;

  localparam int Harnesses = 18;
  localparam int TimeoutCycles = 200000;

  logic                 clk;
  logic [Harnesses-1:0] done;
  logic [Harnesses-1:0] complete;
  int                   errors        [Harnesses];
  int                   total_errors;
  logic                 rst_n;
  logic                 rst_sync_n;
  int                   sync_errors;
  int                   tiling_errors;

  task automatic check_tiling(input string name, input int macro, input int expected_macro,
                              input int rows, input int expected_rows, input int columns,
                              input int expected_columns);
    if (macro != expected_macro || rows != expected_rows || columns != expected_columns) begin
      tiling_errors++;
      $display("%s: macro %0d in %0d x %0d tiles, expected macro %0d in %0d x %0d", name, macro,
               rows, columns, expected_macro, expected_rows, expected_columns);
    end
  endtask

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // FIFOs on flops and on the two-port RAM
  mrm_fifo_harness #(
      .NAME ("fifo_16x32_flops"),
      .DEPTH(16),
      .WIDTH(32),
      .SEED (11)
  ) fifo_flops (
      .clk     (clk),
      .done    (done[0]),
      .errors  (errors[0]),
      .complete(complete[0])
  );

  mrm_fifo_harness #(
      .NAME ("fifo_256x24_ram"),
      .DEPTH(256),
      .WIDTH(24),
      .SEED (12)
  ) fifo_ram (
      .clk     (clk),
      .done    (done[1]),
      .errors  (errors[1]),
      .complete(complete[1])
  );

  // FIFOs whose depth is not a power of two, so the pointers wrap early
  mrm_fifo_harness #(
      .NAME ("fifo_6x16_flops"),
      .DEPTH(6),
      .WIDTH(16),
      .SEED (13)
  ) fifo_odd_flops (
      .clk     (clk),
      .done    (done[12]),
      .errors  (errors[12]),
      .complete(complete[12])
  );

  mrm_fifo_harness #(
      .NAME ("fifo_96x48_ram"),
      .DEPTH(96),
      .WIDTH(48),
      .SEED (14)
  ) fifo_odd_ram (
      .clk     (clk),
      .done    (done[13]),
      .errors  (errors[13]),
      .complete(complete[13])
  );

  // Two-port RAMs on flops and on each register file macro
  mrm_ram_1r1w_harness #(
      .NAME ("ram_1r1w_64x32_flops"),
      .DEPTH(64),
      .WIDTH(32),
      .SEED (21)
  ) ram_1r1w_flops (
      .clk     (clk),
      .done    (done[2]),
      .errors  (errors[2]),
      .complete(complete[2])
  );

  mrm_ram_1r1w_harness #(
      .NAME ("ram_1r1w_1280x24_regfile128x64"),
      .DEPTH(1280),
      .WIDTH(24),
      .SEED (22),
      .READS(20000)
  ) ram_1r1w_rows (
      .clk     (clk),
      .done    (done[3]),
      .errors  (errors[3]),
      .complete(complete[3])
  );

  mrm_ram_1r1w_harness #(
      .NAME ("ram_1r1w_48x100_regfile64x64"),
      .DEPTH(48),
      .WIDTH(100),
      .SEED (23)
  ) ram_1r1w_columns (
      .clk     (clk),
      .done    (done[4]),
      .errors  (errors[4]),
      .complete(complete[4])
  );

  mrm_ram_1r1w_harness #(
      .NAME ("ram_1r1w_20x300_regfile32x46"),
      .DEPTH(20),
      .WIDTH(300),
      .SEED (24)
  ) ram_1r1w_narrow (
      .clk     (clk),
      .done    (done[5]),
      .errors  (errors[5]),
      .complete(complete[5])
  );

  // Flop forms wider than the poison word and one bit wide, whose late
  // samples must differ from the held word
  mrm_ram_1r1w_harness #(
      .NAME ("ram_1r1w_16x100_flops"),
      .DEPTH(16),
      .WIDTH(100),
      .SEED (26)
  ) ram_1r1w_wide_flops (
      .clk     (clk),
      .done    (done[14]),
      .errors  (errors[14]),
      .complete(complete[14])
  );

  mrm_ram_1r1w_harness #(
      .NAME ("ram_1r1w_64x1_flops"),
      .DEPTH(64),
      .WIDTH(1),
      .SEED (27)
  ) ram_1r1w_bit_flops (
      .clk     (clk),
      .done    (done[15]),
      .errors  (errors[15]),
      .complete(complete[15])
  );

  mrm_ram_sp_harness #(
      .NAME ("ram_sp_16x100_flops"),
      .DEPTH(16),
      .WIDTH(100),
      .SEED (36)
  ) ram_sp_wide_flops (
      .clk     (clk),
      .done    (done[16]),
      .errors  (errors[16]),
      .complete(complete[16])
  );

  mrm_ram_sp_harness #(
      .NAME ("ram_sp_64x1_flops"),
      .DEPTH(64),
      .WIDTH(1),
      .SEED (37)
  ) ram_sp_bit_flops (
      .clk     (clk),
      .done    (done[17]),
      .errors  (errors[17]),
      .complete(complete[17])
  );

  // Small two-port RAM placed in a macro on request
  mrm_ram_1r1w_harness #(
      .NAME("ram_1r1w_16x24_forced_regfile32x46"),
      .DEPTH(16),
      .WIDTH(24),
      .SEED(25),
      .FORCE_MACROS(1)
  ) ram_1r1w_forced (
      .clk     (clk),
      .done    (done[10]),
      .errors  (errors[10]),
      .complete(complete[10])
  );

  // Single-port RAMs on flops and on several macros
  mrm_ram_sp_harness #(
      .NAME ("ram_sp_128x16_flops"),
      .DEPTH(128),
      .WIDTH(16),
      .SEED (31)
  ) ram_sp_flops (
      .clk     (clk),
      .done    (done[6]),
      .errors  (errors[6]),
      .complete(complete[6])
  );

  mrm_ram_sp_harness #(
      .NAME ("ram_sp_256x640_sram256x256"),
      .DEPTH(256),
      .WIDTH(640),
      .SEED (32)
  ) ram_sp_wide (
      .clk     (clk),
      .done    (done[7]),
      .errors  (errors[7]),
      .complete(complete[7])
  );

  mrm_ram_sp_harness #(
      .NAME ("ram_sp_1000x20_sram256x32"),
      .DEPTH(1000),
      .WIDTH(20),
      .SEED (33),
      .READS(20000)
  ) ram_sp_deep (
      .clk     (clk),
      .done    (done[8]),
      .errors  (errors[8]),
      .complete(complete[8])
  );

  mrm_ram_sp_harness #(
      .NAME ("ram_sp_64x70_sram64x25"),
      .DEPTH(64),
      .WIDTH(70),
      .SEED (34)
  ) ram_sp_columns (
      .clk     (clk),
      .done    (done[9]),
      .errors  (errors[9]),
      .complete(complete[9])
  );

  // Small single-port RAM placed in a macro on request
  mrm_ram_sp_harness #(
      .NAME("ram_sp_32x20_forced_sram64x21"),
      .DEPTH(32),
      .WIDTH(20),
      .SEED(35),
      .FORCE_MACROS(1)
  ) ram_sp_forced (
      .clk     (clk),
      .done    (done[11]),
      .errors  (errors[11]),
      .complete(complete[11])
  );

  // Reset synchronizer
  mrm_rst_sync rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  initial begin
    sync_errors = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (rst_sync_n !== 1'b0) sync_errors++;
    #0.3 rst_n = 1'b1;
    @(posedge clk);
    #0.1 if (rst_sync_n !== 1'b0) sync_errors++;
    @(posedge clk);
    #0.1 if (rst_sync_n !== 1'b1) sync_errors++;
    #0.3 rst_n = 1'b0;
    #0.1 if (rst_sync_n !== 1'b0) sync_errors++;
    $display("rst_sync: %0d errors", sync_errors);
  end

  // Check the macro choice and tiling of each macro-sized array
  initial begin
    tiling_errors = 0;
    check_tiling("fifo_256x24_ram", fifo_ram.dut.g_ram.storage.g_macros.tiles.MACRO, 0,
                 fifo_ram.dut.g_ram.storage.g_macros.tiles.ROWS, 2,
                 fifo_ram.dut.g_ram.storage.g_macros.tiles.COLUMNS, 1);
    check_tiling("ram_1r1w_1280x24", ram_1r1w_rows.dut.g_macros.tiles.MACRO, 0,
                 ram_1r1w_rows.dut.g_macros.tiles.ROWS, 10,
                 ram_1r1w_rows.dut.g_macros.tiles.COLUMNS, 1);
    check_tiling("ram_1r1w_48x100", ram_1r1w_columns.dut.g_macros.tiles.MACRO, 1,
                 ram_1r1w_columns.dut.g_macros.tiles.ROWS, 1,
                 ram_1r1w_columns.dut.g_macros.tiles.COLUMNS, 2);
    check_tiling("ram_1r1w_20x300", ram_1r1w_narrow.dut.g_macros.tiles.MACRO, 2,
                 ram_1r1w_narrow.dut.g_macros.tiles.ROWS, 1,
                 ram_1r1w_narrow.dut.g_macros.tiles.COLUMNS, 7);
    check_tiling("ram_1r1w_16x24_forced", ram_1r1w_forced.dut.g_macros.tiles.MACRO, 2,
                 ram_1r1w_forced.dut.g_macros.tiles.ROWS, 1,
                 ram_1r1w_forced.dut.g_macros.tiles.COLUMNS, 1);
    check_tiling("ram_sp_256x640", ram_sp_wide.dut.g_macros.tiles.MACRO, 1,
                 ram_sp_wide.dut.g_macros.tiles.ROWS, 1, ram_sp_wide.dut.g_macros.tiles.COLUMNS, 3);
    check_tiling("ram_sp_1000x20", ram_sp_deep.dut.g_macros.tiles.MACRO, 3,
                 ram_sp_deep.dut.g_macros.tiles.ROWS, 4, ram_sp_deep.dut.g_macros.tiles.COLUMNS, 1);
    check_tiling("ram_sp_64x70", ram_sp_columns.dut.g_macros.tiles.MACRO, 7,
                 ram_sp_columns.dut.g_macros.tiles.ROWS, 1,
                 ram_sp_columns.dut.g_macros.tiles.COLUMNS, 3);
    check_tiling("ram_sp_32x20_forced", ram_sp_forced.dut.g_macros.tiles.MACRO, 6,
                 ram_sp_forced.dut.g_macros.tiles.ROWS, 1, ram_sp_forced.dut.g_macros.tiles.COLUMNS,
                 1);
  end

  // Wait for every harness, then judge
  initial begin
    fork
      wait (&done);
      begin
        repeat (TimeoutCycles) @(posedge clk);
        $display("TEST FAILED: time-out, done %b", done);
        $finish;
      end
    join_any
    total_errors = sync_errors + tiling_errors;
    for (int index = 0; index < Harnesses; index++) begin
      total_errors += errors[index];
    end
    $display("%0d errors, complete %b", total_errors, complete);
    if (total_errors == 0 && &complete) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
