// Two-port RAM wrapper

// Read during write to the same address returns the old data.
// Read data appears in the cycle after rd_en and is defined only then.
// Contents are undefined after a reset, because a write in the last cycle
// before reset can be lost in the macro path.
// Arrays of up to FLOP_LIMIT bits are flops. Larger arrays tile the fakeregfile
// macro that gives the smallest placed area, halo included. The single-port
// fakeram7 macros are never used here because they cannot read and write in
// one cycle.
module mrm_ram_1r1w #(
    parameter DEPTH      = 64,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = $clog2(DEPTH)
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;
  localparam MACRO_COUNT = 3;

  // Leave the constant functions out of coverage, they run only at elaboration
  // verilator coverage_off

  // Macro table, area in units of 0.01 um^2 with a 2 um halo on every side
  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 46624;
        1: macro_area = 39680;
        default: macro_area = 21008;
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
        if (wr_en) begin
          memory[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= memory[rd_addr];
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

      reg                          pending_valid_q;
      reg  [       ADDR_WIDTH-1:0] pending_addr_q;
      reg  [            WIDTH-1:0] pending_data_q;
      reg                          forward_q;
      reg  [            WIDTH-1:0] forward_data_q;
      wire [  FULL_ADDR_WIDTH-1:0] full_wr_addr;
      wire [  FULL_ADDR_WIDTH-1:0] full_rd_addr;
      wire [        ROW_WIDTH-1:0] wr_row;
      wire [        ROW_WIDTH-1:0] rd_row;
      reg  [        ROW_WIDTH-1:0] rd_row_q;
      wire [     PADDED_WIDTH-1:0] padded_wr_data;
      wire [ROWS*PADDED_WIDTH-1:0] rows_rd_data;
      wire [     PADDED_WIDTH-1:0] padded_rd_data;

      // Hold each write for one cycle before it reaches the macro. The
      // fakeregfile views give no rule for a read and a write of one address
      // at the same edge, so a colliding read takes its data from this stage.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_valid_q <= 1'b0;
        end else begin
          pending_valid_q <= wr_en;
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          pending_addr_q <= wr_addr;
          pending_data_q <= wr_data;
        end
      end

      // Forward a write that reaches the macro at the read edge
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          forward_q <= 1'b0;
        end else if (rd_en) begin
          forward_q <= pending_valid_q && (pending_addr_q == rd_addr);
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          forward_data_q <= pending_data_q;
        end
      end

      // Split addresses into row select and macro address
      assign full_wr_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, pending_addr_q};
      assign full_rd_addr = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
      assign wr_row = full_wr_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign rd_row = full_rd_addr[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH];

      if (PADDED_WIDTH > WIDTH) begin : g_pad
        assign padded_wr_data = {{(PADDED_WIDTH - WIDTH) {1'b0}}, pending_data_q};
      end else begin : g_no_pad
        assign padded_wr_data = pending_data_q;
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign padded_rd_data = rows_rd_data[rd_row_q*PADDED_WIDTH+:PADDED_WIDTH];
      assign rd_data = forward_q ? forward_data_q : padded_rd_data[WIDTH-1:0];

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_wr_en;
        wire row_rd_en;

        assign row_wr_en = pending_valid_q && (wr_row == row);
        assign row_rd_en = rd_en && (rd_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LOW = row * PADDED_WIDTH + column * MACRO_WIDTH;

          wire [     MACRO_WIDTH-1:0] tile_wr_data;
          wire [     MACRO_WIDTH-1:0] tile_rd_data;
          wire [MACRO_ADDR_WIDTH-1:0] tile_wr_addr;
          wire [MACRO_ADDR_WIDTH-1:0] tile_rd_addr;

          assign tile_wr_data = padded_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign tile_wr_addr = full_wr_addr[MACRO_ADDR_WIDTH-1:0];
          assign tile_rd_addr = full_rd_addr[MACRO_ADDR_WIDTH-1:0];
          assign rows_rd_data[LOW+:MACRO_WIDTH] = tile_rd_data;

          // Place one macro of the chosen type, every bit written
          case (MACRO)
            0: begin : g_128x64
              fakeregfile_128x64 macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (tile_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (tile_rd_addr),
                  .rdata_out(tile_rd_data)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (tile_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (tile_rd_addr),
                  .rdata_out(tile_rd_data)
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 macro (
                  .wclk     (clk),
                  .wen_in   (row_wr_en),
                  .waddr_in (tile_wr_addr),
                  .wdata_in (tile_wr_data),
                  .wmask_in ({MACRO_WIDTH{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (row_rd_en),
                  .raddr_in (tile_rd_addr),
                  .rdata_out(tile_rd_data)
              );
            end
          endcase
        end
      end
    end
  endgenerate

endmodule
