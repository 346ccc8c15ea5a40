// Reset synchronizer

module mrm_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg rst_meta_n;
  reg rst_hold_n;

  // Release on the second edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta_n <= 1'b0;
      rst_hold_n <= 1'b0;
    end else begin
      rst_meta_n <= 1'b1;
      rst_hold_n <= rst_meta_n;
    end
  end

  assign rst_sync_n = rst_hold_n;

endmodule
