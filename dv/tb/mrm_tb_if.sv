// Top-level testbench interface

interface mrm_tb_if (
    input logic clk
);
  logic          rst_n;

  // Testbench time base, cycles since reset ended
  logic          run;
  longint        cycle;

  logic          s_axil_awvalid;
  logic          s_axil_awready;
  logic   [11:0] s_axil_awaddr;
  logic   [ 2:0] s_axil_awprot;
  logic          s_axil_wvalid;
  logic          s_axil_wready;
  logic   [31:0] s_axil_wdata;
  logic   [ 3:0] s_axil_wstrb;
  logic          s_axil_bvalid;
  logic          s_axil_bready;
  logic   [ 1:0] s_axil_bresp;
  logic          s_axil_arvalid;
  logic          s_axil_arready;
  logic   [11:0] s_axil_araddr;
  logic   [ 2:0] s_axil_arprot;
  logic          s_axil_rvalid;
  logic          s_axil_rready;
  logic   [31:0] s_axil_rdata;
  logic   [ 1:0] s_axil_rresp;

  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic   [ 3:0] m_axi_awid;
  logic   [63:0] m_axi_awaddr;
  logic   [ 7:0] m_axi_awlen;
  logic   [ 2:0] m_axi_awsize;
  logic   [ 1:0] m_axi_awburst;
  logic          m_axi_awlock;
  logic   [ 3:0] m_axi_awcache;
  logic   [ 2:0] m_axi_awprot;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic   [63:0] m_axi_wdata;
  logic   [ 7:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_bvalid;
  logic          m_axi_bready;
  logic   [ 3:0] m_axi_bid;
  logic   [ 1:0] m_axi_bresp;

  logic          irq;

  logic          adc_valid;
  logic          adc_frame_start;
  logic   [ 7:0] adc_i0;
  logic   [ 7:0] adc_q0;
  logic   [ 7:0] adc_i1;
  logic   [ 7:0] adc_q1;
endinterface
