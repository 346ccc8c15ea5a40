// Verify build stream port

interface mrm_tbv_stream_if (
    input logic clk
);
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [63:0] s_axis_tdata;
  logic        s_axis_tuser;
  logic        s_axis_tlast;
endinterface
