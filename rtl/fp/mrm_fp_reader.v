// First-path row reader

module mrm_fp_reader (
    clk,
    rst_n,
    clear,
    pass,
    final_pass,
    window_rows,
    cor_wb_valid,
    cor_wb_row,
    cor_wb_i,
    cor_wb_q,
    cor_rd_valid,
    cor_rd_tag,
    cor_rd_row,
    cor_rd_i,
    cor_rd_q,
    rd_req,
    rd_row,
    busy,
    out_valid,
    out_word,
    out_i,
    out_q
);

  `include "mrm_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WMAX = 1024;
  parameter integer LANES = 128;

  localparam integer PAR = MRM_FP_PAR;
  localparam integer ROWS = WMAX / LANES;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer GROUPS = LANES / PAR;
  localparam integer GROUP_W = $clog2(GROUPS);
  localparam integer ROW_BITS = LANES * MRM_CIR_W;
  localparam integer GROUP_BITS = PAR * MRM_CIR_W;
  localparam [GROUP_W-1:0] LAST_GROUP = {GROUP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire pass;
  input wire final_pass;
  input wire [ROW_W:0] window_rows;
  input wire cor_wb_valid;
  input wire [ROW_W-1:0] cor_wb_row;
  input wire [ROW_BITS-1:0] cor_wb_i;
  input wire [ROW_BITS-1:0] cor_wb_q;
  input wire cor_rd_valid;
  input wire cor_rd_tag;
  input wire [ROW_W-1:0] cor_rd_row;
  input wire [ROW_BITS-1:0] cor_rd_i;
  input wire [ROW_BITS-1:0] cor_rd_q;
  output wire rd_req;
  output wire [ROW_W-1:0] rd_row;
  output wire busy;
  output wire out_valid;
  output wire [ROW_W+GROUP_W-1:0] out_word;
  output wire [GROUP_BITS-1:0] out_i;
  output wire [GROUP_BITS-1:0] out_q;

  reg row_busy_q;
  reg [ROW_W-1:0] row_q;
  reg [GROUP_W-1:0] group_q;
  reg [ROW_BITS-1:0] row_i_q;
  reg [ROW_BITS-1:0] row_q_q;
  reg [ROW_W:0] next_row_q;
  reg outstanding_q;
  reg [ROW_W:0] rows_in_q;
  wire wb_take;
  wire rd_take;
  wire row_load;
  wire [ROW_W-1:0] load_row;
  wire [ROW_BITS-1:0] load_i;
  wire [ROW_BITS-1:0] load_q;
  wire request;

  // Take a write-back or read row
  assign wb_take = cor_wb_valid && pass && !final_pass;
  assign rd_take = cor_rd_valid && !cor_rd_tag && pass && final_pass;
  assign row_load = wb_take || rd_take;
  assign load_row = wb_take ? cor_wb_row : cor_rd_row;
  assign load_i = wb_take ? cor_wb_i : cor_rd_i;
  assign load_q = wb_take ? cor_wb_q : cor_rd_q;

  // Request the next row as the last group leaves
  assign request = pass && final_pass && (next_row_q != window_rows) && !outstanding_q &&
      (!row_busy_q || group_q == LAST_GROUP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q    <= {(ROW_W + 1) {1'b0}};
      outstanding_q <= 1'b0;
      rows_in_q     <= {(ROW_W + 1) {1'b0}};
    end else if (clear) begin
      next_row_q    <= {(ROW_W + 1) {1'b0}};
      outstanding_q <= 1'b0;
      rows_in_q     <= {(ROW_W + 1) {1'b0}};
    end else begin
      if (request) begin
        next_row_q    <= next_row_q + 1'b1;
        outstanding_q <= 1'b1;
      end else if (rd_take) begin
        outstanding_q <= 1'b0;
      end
      if (row_load) begin
        rows_in_q <= rows_in_q + 1'b1;
      end
    end
  end

  // Shift four lags a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_busy_q <= 1'b0;
      group_q    <= {GROUP_W{1'b0}};
      row_q      <= {ROW_W{1'b0}};
    end else if (clear) begin
      row_busy_q <= 1'b0;
      group_q    <= {GROUP_W{1'b0}};
    end else if (row_load) begin
      row_busy_q <= 1'b1;
      group_q    <= {GROUP_W{1'b0}};
      row_q      <= load_row;
    end else if (row_busy_q) begin
      group_q <= group_q + 1'b1;
      if (group_q == LAST_GROUP) begin
        row_busy_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (row_load) begin
      row_i_q <= load_i;
      row_q_q <= load_q;
    end else if (row_busy_q) begin
      row_i_q <= {{GROUP_BITS{1'b0}}, row_i_q[ROW_BITS-1:GROUP_BITS]};
      row_q_q <= {{GROUP_BITS{1'b0}}, row_q_q[ROW_BITS-1:GROUP_BITS]};
    end
  end

  assign rd_req    = request;
  assign rd_row    = next_row_q[ROW_W-1:0];
  assign busy      = pass && final_pass && (rows_in_q != window_rows);
  assign out_valid = row_busy_q;
  assign out_word  = {row_q, group_q};
  assign out_i     = row_i_q[GROUP_BITS-1:0];
  assign out_q     = row_q_q[GROUP_BITS-1:0];

endmodule
