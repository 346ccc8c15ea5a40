// Register slave checker

module mrm_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        irq,
    input logic [ 4:0] irq_status,
    input logic [ 4:0] irq_enable,
    input logic        ar_held_q,
    input logic [ 9:0] ar_word_q,
    input logic        reg_push,
    input logic [ 2:0] seq_queue_count,
    input logic        reg_key_stage_we,
    input logic [31:0] reg_key_stage_wdata
);

  // Check nothing before the first clock edge that sees reset. From random
  // initial state the synchronized reset can start high with no falling edge,
  // and the design then runs one cycle from that state before it is reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  final begin
    if (!reset_seen) $error("%m: reset never seen at a clock edge, so nothing was checked");
  end

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("mrm_regs: port open in reset");

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("mrm_regs: write response dropped or changed");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("mrm_regs: read response dropped or changed");

  // One transfer in flight per direction
  a_one_write :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else $error("mrm_regs: write accepted with a response pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("mrm_regs: read accepted with a response pending");

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10})
  else $error("mrm_regs: write response other than OKAY or SLVERR");

  a_rresp_code :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10})
  else $error("mrm_regs: read response other than OKAY or SLVERR");

  // Level interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) irq == |(irq_status & irq_enable))
  else $error("mrm_regs: irq does not follow status and enable");

  // Key staging reads as zero
  a_key_stage_reads_zero :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      ar_held_q && (ar_word_q[9:2] == 8'hC0) |=> s_axil_rdata == 32'd0)
  else $error("mrm_regs: key staging word on read data");

  a_key_data_cleared :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n)
      !reg_key_stage_we |-> reg_key_stage_wdata == 32'd0)
  else $error("mrm_regs: key word held outside its write");

  // No push into a full queue
  a_push_room :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) reg_push |-> seq_queue_count < 3'd4 || $past(
      seq_queue_count
  ) < 3'd4)
  else $error("mrm_regs: push with the queue full");

endmodule
