// Correlator CIR bank

module mrm_corr_bank #(
    parameter ROWS  = 8,
    parameter ROW_W = $clog2(ROWS),
    parameter WIDTH = 832
) (
    clk,
    rst_n,
    task_keep_s2,
    task_row_s2,
    task_keep_s3,
    task_row_s3,
    ext_req,
    ext_req_row,
    sum_s4,
    rd_data
);

  input wire clk;
  input wire rst_n;
  input wire task_keep_s2;
  input wire [ROW_W-1:0] task_row_s2;
  input wire task_keep_s3;
  input wire [ROW_W-1:0] task_row_s3;
  input wire ext_req;
  input wire [ROW_W-1:0] ext_req_row;
  input wire [WIDTH-1:0] sum_s4;
  output wire [WIDTH-1:0] rd_data;

  reg             read_en_s3;
  reg [ROW_W-1:0] read_row_s3;
  reg             write_en_s4;
  reg [ROW_W-1:0] write_row_s4;

  // Register the RAM controls a stage early. The copies sit in one instance
  // per bank, because synthesis merges equal flops within a module, and one
  // merged enable would drive the write and read stages of every bank
  // through one gate.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en_s3  <= 1'b0;
      write_en_s4 <= 1'b0;
    end else begin
      read_en_s3  <= task_keep_s2 || ext_req;
      write_en_s4 <= task_keep_s3;
    end
  end

  always @(posedge clk) begin
    read_row_s3  <= task_keep_s2 ? task_row_s2 : ext_req_row;
    write_row_s4 <= task_row_s3;
  end

  // Store one row of the bank's lanes per word
  mrm_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_en_s4),
      .wr_addr(write_row_s4),
      .wr_data(sum_s4),
      .rd_en  (read_en_s3),
      .rd_addr(read_row_s3),
      .rd_data(rd_data),
      .forward()
  );

endmodule
