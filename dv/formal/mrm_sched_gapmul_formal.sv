// Gap step multiplier proof harness

module mrm_sched_gapmul_formal #(
    parameter int GapLimit = 16,
    parameter int Lane = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic [30:0] ratio,
    input logic [49:0] base_step,
    input logic [15:0] gap0,
    input logic [15:0] gap1,
    input logic [15:0] gap2
);

  localparam int AccW = 50;
  localparam int SliceW = AccW / 2;
  localparam int GapW = $clog2(GapLimit);

  logic            ready;
  logic [AccW-1:0] gap_step0;
  logic [AccW-1:0] gap_step1;
  logic [AccW-1:0] gap_step2;

  mrm_sched_gapmul dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .ratio    (ratio),
      .base_step(base_step),
      .gap0     (gap0),
      .gap1     (gap1),
      .gap2     (gap2),
      .ready    (ready),
      .gap_step0(gap_step0),
      .gap_step1(gap_step1),
      .gap_step2(gap_step2)
  );

  // Start in reset, then stay out of it
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb begin
    if (first_q) assume (!rst_n);
    else assume (rst_n);
  end

  // Gaps as short as in the position proof
  always_comb assume (gap0 < 16'(GapLimit) && gap1 < 16'(GapLimit) && gap2 < 16'(GapLimit));

  // Hold the operands from the start on. The multiplier reads them only at
  // its start, so holding them loses no behaviour and lets the expected
  // step be formed from the inputs.
  logic            started_q;
  logic            checked;
  logic [    30:0] ratio_q;
  logic [AccW-1:0] base_q;
  logic [    15:0] gap_held_q      [3];
  logic [AccW-1:0] ratio_twice;
  logic [GapW-1:0] gap_q           [3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (start) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ratio_q       <= ratio;
    base_q        <= base_step;
    gap_held_q[0] <= gap0;
    gap_held_q[1] <= gap1;
    gap_held_q[2] <= gap2;
  end

  assign checked = rst_n && !first_q && started_q && !start;

  always_comb begin
    if (checked) begin
      assume (ratio == ratio_q && base_step == base_q);
      assume (gap0 == gap_held_q[0] && gap1 == gap_held_q[1] && gap2 == gap_held_q[2]);
    end
  end

  assign ratio_twice = {ratio, 1'b0};
  assign gap_q[0] = gap0[GapW-1:0];
  assign gap_q[1] = gap1[GapW-1:0];
  assign gap_q[2] = gap2[GapW-1:0];

  // Expected step after each multiplicand bit, base + 2 * GAP * R at the end
  logic [AccW-1:0] chain      [3][GapW+1];
  logic [     4:0] bits_done;
  logic [     4:0] bits_summed;
  logic [AccW-1:0] gap_step   [3];

  assign bits_done = (dut.iter_q < 4'(GapW)) ? 5'(dut.iter_q) : 5'(GapW);
  assign bits_summed = (dut.iter_q < 4'(GapW)) ? 5'(dut.iter_q) + 5'd1 : 5'(GapW);
  assign gap_step[0] = gap_step0;
  assign gap_step[1] = gap_step1;
  assign gap_step[2] = gap_step2;

  always_comb begin
    if (checked) begin
      a_phase : assert (dut.busy_q != dut.ready_q);
      a_multiplicand : assert (!dut.busy_q || dut.multiplicand_q == ratio_twice << dut.iter_q);
    end
  end

  for (genvar g = 0; g < 3; g++) begin : g_gap
    always_comb begin
      chain[g][0] = base_step;
      for (int bit_index = 0; bit_index < GapW; bit_index++) begin
        chain[g][bit_index+1] = chain[g][bit_index] +
            (gap_q[g][bit_index] ? ratio_twice << bit_index : '0);
      end
    end

    // Check the partial step of every iteration and the result, one lane
    // per task because the lanes are copies and one lane proves fastest
    always_comb begin
      if (checked && g == Lane) begin
        if (dut.ready_q) begin
          a_ready : assert (gap_step[g] == chain[g][GapW]);
        end else begin
          a_bits : assert (dut.gap_q[g] == 16'(gap_q[g]) >> dut.iter_q);
          if (!dut.half_q) begin
            a_low : assert ({dut.high_q[g], dut.low_q[g]} == chain[g][bits_done]);
          end else begin
            a_take : assert (dut.take_q[g] == dut.gap_q[g][0]);
            a_high : assert ({dut.high_q[g] + (dut.take_q[g] ?
                dut.multiplicand_q[AccW-1:SliceW] : '0) + SliceW'(dut.carry_q[g]),
                dut.low_q[g]} == chain[g][bits_summed]);
          end
        end
      end
    end
  end

  // Reach the end of a multiplication
  always_comb begin
    if (rst_n && !first_q) begin
      c_ready : cover (started_q && ready && gap_q[Lane] == GapW'(GapLimit - 1));
    end
  end

endmodule
