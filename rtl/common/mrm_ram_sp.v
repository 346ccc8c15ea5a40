// Single-port RAM wrapper

// One access per cycle: a write when en and wr_en are high, a read when en is
// high alone. Read data appears in the next cycle and is defined only then.
// Arrays of up to FLOP_LIMIT bits are flops. Larger arrays tile the fakeram7
// single-port macro that gives the smallest placed area, halo included.
module mrm_ram_sp #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wr_data,
    output wire [     WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;
  localparam MACRO_COUNT = 9;

  // Leave the constant functions out of coverage, they run only at elaboration
  // verilator coverage_off

  // Macro table, area in units of 0.01 um^2 with a 2 um halo on every side
  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 64;
        1: macro_depth = 256;
        2: macro_depth = 128;
        3: macro_depth = 256;
        4: macro_depth = 256;
        5: macro_depth = 2048;
        6: macro_depth = 64;
        7: macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 256;
        1: macro_width = 256;
        2: macro_width = 64;
        3: macro_width = 32;
        4: macro_width = 34;
        5: macro_width = 39;
        6: macro_width = 21;
        7: macro_width = 25;
        default: macro_width = 28;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 189484;
        1: macro_area = 328240;
        2: macro_area = 53248;
        3: macro_area = 57040;
        4: macro_area = 59800;
        5: macro_area = 416264;
        6: macro_area = 14592;
        7: macro_area = 17200;
        default: macro_area = 18700;
      endcase
    end
  endfunction

  // Pick the macro with the smallest tiled area, first one on a tie
  function integer best_macro;
    input integer depth;
    input integer width;
    integer index;
    integer cost;
    integer best_cost;
    begin
      best_macro = 0;
      best_cost  = 0;
      for (index = 0; index < MACRO_COUNT; index = index + 1) begin
        cost = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
            ((width + macro_width(index) - 1) / macro_width(index)) * macro_area(index);
        if (index == 0 || cost < best_cost) begin
          best_macro = index;
          best_cost  = cost;
        end
      end
    end
  endfunction

  // verilator coverage_on

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Access flop array
      always @(posedge clk) begin
        if (en && wr_en) begin
          memory[addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (en && !wr_en) begin
          rd_data_q <= memory[addr];
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_macros
      localparam MACRO = best_macro(DEPTH, WIDTH);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_WIDTH = $clog2(ROWS) + 1;
      localparam FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;
      localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

      wire [  FULL_ADDR_WIDTH-1:0] full_addr;
      wire [        ROW_WIDTH-1:0] row;
      wire [ MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [     PADDED_WIDTH-1:0] padded_wr_data;
      wire [ROWS*PADDED_WIDTH-1:0] rows_rd_data;
      wire [     PADDED_WIDTH-1:0] padded_rd_data;
      reg  [        ROW_WIDTH-1:0] rd_row_q;

      // Split address into row select and macro address
      assign full_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      assign row = full_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign macro_addr = full_addr[MACRO_ADDR_WIDTH-1:0];
      if (PADDED_WIDTH > WIDTH) begin : g_pad
        assign padded_wr_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
      end else begin : g_no_pad
        assign padded_wr_data = wr_data;
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (en && !wr_en) begin
          rd_row_q <= row;
        end
      end

      assign padded_rd_data = rows_rd_data[rd_row_q*PADDED_WIDTH+:PADDED_WIDTH];
      assign rd_data = padded_rd_data[WIDTH-1:0];

      genvar row_index;
      genvar column;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        wire row_en;

        assign row_en = en && (row == row_index);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LOW = row_index * PADDED_WIDTH + column * MACRO_WIDTH;

          wire [MACRO_WIDTH-1:0] tile_wr_data;
          wire [MACRO_WIDTH-1:0] tile_rd_data;

          assign tile_wr_data = padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign rows_rd_data[LOW+:MACRO_WIDTH] = tile_rd_data;

          // Place one macro of the chosen type
          case (MACRO)
            0: begin : g_64x256
              fakeram7_64x256 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            1: begin : g_256x256
              fakeram7_256x256 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            2: begin : g_128x64
              fakeram7_128x64 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            3: begin : g_256x32
              fakeram7_256x32 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            4: begin : g_256x34
              fakeram7_256x34 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            5: begin : g_2048x39
              fakeram7_2048x39 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            6: begin : g_64x21
              fakeram7_64x21 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            default:
            begin : g_64x28
              fakeram7_64x28 macro (
                  .clk    (clk),
                  .ce_in  (row_en),
                  .we_in  (wr_en),
                  .addr_in(macro_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
          endcase
        end
      end
    end
  endgenerate

endmodule
