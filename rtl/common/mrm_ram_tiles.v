// RAM macro tiles

module mrm_ram_tiles #(
    parameter TWO_PORT   = 1,
    parameter DEPTH      = 1024,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

  `include "mrm_ram_macros.vh"

  localparam MACRO = mrm_ram_best_macro(TWO_PORT, DEPTH, WIDTH);
  localparam MACRO_DEPTH = mrm_ram_macro_depth(TWO_PORT, MACRO);
  localparam MACRO_WIDTH = mrm_ram_macro_width(TWO_PORT, MACRO);
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_WIDTH = $clog2(ROWS) + 1;
  localparam FULL_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;
  localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  wire [  FULL_ADDR_WIDTH-1:0] full_wr_addr;
  wire [  FULL_ADDR_WIDTH-1:0] full_rd_addr;
  wire [        ROW_WIDTH-1:0] wr_row;
  wire [        ROW_WIDTH-1:0] rd_row;
  wire [ MACRO_ADDR_WIDTH-1:0] macro_wr_addr;
  wire [ MACRO_ADDR_WIDTH-1:0] macro_rd_addr;
  reg  [        ROW_WIDTH-1:0] rd_row_q;
  wire [     PADDED_WIDTH-1:0] padded_wr_data;
  wire [ROWS*PADDED_WIDTH-1:0] rows_rd_data;
  wire [     PADDED_WIDTH-1:0] padded_rd_data;

  // Split row and macro address
  assign full_wr_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
  assign full_rd_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
  assign wr_row = full_wr_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
  assign rd_row = full_rd_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
  assign macro_wr_addr = full_wr_addr[MACRO_ADDR_WIDTH-1:0];
  assign macro_rd_addr = full_rd_addr[MACRO_ADDR_WIDTH-1:0];

  generate
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wr_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
    end else begin : g_no_pad
      assign padded_wr_data = wr_data;
    end
  endgenerate

  // Remember the answering row
  always @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  assign padded_rd_data = rows_rd_data[rd_row_q*PADDED_WIDTH+:PADDED_WIDTH];
  assign rd_data = padded_rd_data[WIDTH-1:0];

  genvar row;
  genvar column;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_wr_en;
      wire row_rd_en;

      assign row_wr_en = wr_en && (wr_row == row);
      assign row_rd_en = rd_en && (rd_row == row);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam LOW = row * PADDED_WIDTH + column * MACRO_WIDTH;

        wire [MACRO_WIDTH-1:0] tile_wr_data;
        wire [MACRO_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign rows_rd_data[LOW+:MACRO_WIDTH] = tile_rd_data;

        // Place one chosen macro
        if (TWO_PORT != 0) begin : g_regfile
          case (MACRO)
            0: begin : g_128x64
              fakeregfile_128x64 macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rd_data)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rd_data)
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (macro_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (macro_rd_addr),
                  .rdata_out(tile_rd_data)
              );
            end
          endcase
        end else begin : g_sram
          wire                        tile_en;
          wire [MACRO_ADDR_WIDTH-1:0] tile_addr;

          // Write when asked, otherwise read
          assign tile_en   = row_wr_en || row_rd_en;
          assign tile_addr = wr_en ? macro_wr_addr : macro_rd_addr;

          case (MACRO)
            0: begin : g_64x256
              fakeram7_64x256 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            1: begin : g_256x256
              fakeram7_256x256 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            2: begin : g_128x64
              fakeram7_128x64 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            3: begin : g_256x32
              fakeram7_256x32 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            4: begin : g_256x34
              fakeram7_256x34 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            5: begin : g_2048x39
              fakeram7_2048x39 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            6: begin : g_64x21
              fakeram7_64x21 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wr_data),
                  .rd_out (tile_rd_data)
              );
            end
            default:
            begin : g_64x28
              fakeram7_64x28 macro (
                  .clk    (clk),
                  .ce_in  (tile_en),
                  .we_in  (wr_en),
                  .addr_in(tile_addr),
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
