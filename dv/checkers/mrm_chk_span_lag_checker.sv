// Span lag datapath checker

module mrm_chk_span_lag_checker #(
    parameter int WIDE_W = 90,
    parameter int U_W    = 84
) (
    input logic              clk,
    input logic              rst_n,
    input logic              limit_valid,
    input logic [WIDE_W-1:0] u_final,
    input logic [WIDE_W-1:0] limit_value
);

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // The datapath tests neither U nor the limit against its width, because
  // the widths of their terms keep both inside it. A width test's item,
  // whose results are not used, can have a negative limit.
  a_u_fits :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) limit_valid |-> $signed(
      u_final
  ) >= -(WIDE_W'(1) <<< (U_W - 1)) && $signed(
      u_final
  ) < (WIDE_W'(1) <<< (U_W - 1)))
  else $error("mrm_chk_span_lag %m: U %0d past %0d bits", $signed(u_final), U_W);

  a_limit_fits :
  assert property (@(posedge clk) disable iff (!reset_seen || !rst_n) limit_valid |-> $signed(
      limit_value
  ) >= -(WIDE_W'(1) <<< (U_W - 1)) && $signed(
      limit_value
  ) < (WIDE_W'(1) <<< (U_W - 1)))
  else $error("mrm_chk_span_lag %m: limit %0d past %0d bits", limit_value, U_W);

endmodule
