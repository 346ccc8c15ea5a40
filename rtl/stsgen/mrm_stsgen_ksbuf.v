// Keystream block buffer

module mrm_stsgen_ksbuf #(
    parameter DEPTH   = 2,
    parameter WIDTH   = 128,
    parameter PTR_W   = 1,
    parameter COUNT_W = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_ENTRY = LAST_INDEX[PTR_W-1:0];

  reg     [DEPTH*WIDTH-1:0] entries_q;
  reg     [      PTR_W-1:0] write_ptr_q;
  reg     [      PTR_W-1:0] read_ptr_q;
  reg     [    COUNT_W-1:0] count_q;
  reg     [      WIDTH-1:0] head_data;
  integer                   index;
  wire                      pop;

  assign pop = out_valid && out_ready;

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else if (flush) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_ENTRY) ? {PTR_W{1'b0}} : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_ENTRY) ? {PTR_W{1'b0}} : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Zero an entry as it leaves and every entry on a flush, so an empty
  // slot never holds keystream
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entries_q[entry*WIDTH+:WIDTH] <= {WIDTH{1'b0}};
        end else if (flush) begin
          entries_q[entry*WIDTH+:WIDTH] <= {WIDTH{1'b0}};
        end else if (push && write_ptr_q == entry) begin
          entries_q[entry*WIDTH+:WIDTH] <= push_data;
        end else if (pop && read_ptr_q == entry) begin
          entries_q[entry*WIDTH+:WIDTH] <= {WIDTH{1'b0}};
        end
      end
    end
  endgenerate

  assign out_valid = (count_q != {COUNT_W{1'b0}});

  // Head entry
  always @(*) begin
    head_data = {WIDTH{1'b0}};
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (read_ptr_q == index[PTR_W-1:0]) begin
        head_data = entries_q[index*WIDTH+:WIDTH];
      end
    end
  end

  assign out_data = head_data;
  assign count = count_q;

endmodule
