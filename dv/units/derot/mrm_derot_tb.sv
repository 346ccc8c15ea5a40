// Derotator unit testbench

`timescale 1ns / 1ps

module mrm_derot_tb;

  `include "mrm_defs.vh"

  localparam int Seed = 777;
  localparam int PpmInc = 1118481;
  localparam int LongPairs = 330000;

  logic                  clk;
  logic                  rst_n;
  logic [MRM_DESC_W-1:0] seq_desc;
  logic                  ing_valid;
  logic                  ing_sof;
  logic [ MRM_IDX_W-1:0] ing_idx;
  logic [ MRM_ING_W-1:0] ing_i0;
  logic [ MRM_ING_W-1:0] ing_q0;
  logic [ MRM_ING_W-1:0] ing_i1;
  logic [ MRM_ING_W-1:0] ing_q1;
  logic                  rot_valid;
  logic                  rot_sof;
  logic [ MRM_IDX_W-1:0] rot_idx;
  logic [ MRM_ROT_W-1:0] rot_i0;
  logic [ MRM_ROT_W-1:0] rot_q0;
  logic [ MRM_ROT_W-1:0] rot_i1;
  logic [ MRM_ROT_W-1:0] rot_q1;

  mrm_derot dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .seq_desc (seq_desc),
      .ing_valid(ing_valid),
      .ing_sof  (ing_sof),
      .ing_idx  (ing_idx),
      .ing_i0   (ing_i0),
      .ing_q0   (ing_q0),
      .ing_i1   (ing_i1),
      .ing_q1   (ing_q1),
      .rot_valid(rot_valid),
      .rot_sof  (rot_sof),
      .rot_idx  (rot_idx),
      .rot_i0   (rot_i0),
      .rot_q0   (rot_q0),
      .rot_i1   (rot_i1),
      .rot_q1   (rot_q1)
  );

  typedef struct {
    logic sof;
    int   idx;
    int   value[4];
  } expected_t;

  int        cos_table    [257];
  expected_t expected     [  $];
  int        errors;
  int        compared;
  int        frames;
  longint    turns;
  longint    frame_phase0;
  longint    frame_inc;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int to_signed(input int value, input int width);
    int v;
    v = value & ((1 << width) - 1);
    if (v >= (1 << (width - 1))) v -= (1 << width);
    return v;
  endfunction

  // Rotate one sample by the negative phase of index n
  task automatic rotate(input longint n, input int d_i, input int d_q, output int r_i,
                        output int r_q);
    longint phase;
    int angle;
    int quadrant;
    int k;
    int c;
    int s;
    phase = (frame_phase0 + n * frame_inc) & 64'hFFFF_FFFF;
    angle = int'(phase >> 22);
    quadrant = angle >> 8;
    k = angle & 255;
    case (quadrant)
      0: begin
        c = cos_table[k];
        s = cos_table[256-k];
      end
      1: begin
        c = -cos_table[256-k];
        s = cos_table[k];
      end
      2: begin
        c = -cos_table[k];
        s = -cos_table[256-k];
      end
      default: begin
        c = cos_table[256-k];
        s = -cos_table[k];
      end
    endcase
    r_i = (d_i * c + d_q * s + 128) >>> 8;
    r_q = (d_q * c - d_i * s + 128) >>> 8;
  endtask

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t ERROR %s", $time, message);
  endtask

  // Compare every output pair
  always @(posedge clk) begin
    if (rst_n && rot_valid) begin
      expected_t want;
      int got[4];
      got[0] = to_signed(int'(rot_i0), MRM_ROT_W);
      got[1] = to_signed(int'(rot_q0), MRM_ROT_W);
      got[2] = to_signed(int'(rot_i1), MRM_ROT_W);
      got[3] = to_signed(int'(rot_q1), MRM_ROT_W);
      if (expected.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        want = expected.pop_front();
        if (rot_sof !== want.sof || int'(rot_idx) != want.idx)
          fail($sformatf("sof/idx %0b/%0d, expected %0b/%0d", rot_sof, rot_idx, want.sof, want.idx
               ));
        for (int lane = 0; lane < 4; lane++) begin
          if (got[lane] != want.value[lane])
            fail($sformatf(
                 "idx %0d lane %0d: got %0d expected %0d",
                 want.idx,
                 lane,
                 got[lane],
                 want.value[lane]
                 ));
        end
        compared += 4;
      end
    end
  end

  function automatic int random_sample(input int style);
    case (style)
      0: return $urandom_range(0, 510) - 255;
      default: return ($urandom_range(0, 1) != 0) ? 255 : -255;
    endcase
  endfunction

  // Send one frame from index 0
  task automatic run_frame(input int inc, input int phase0, input int pairs, input int style,
                           input int stall_percent, input int lead = 2);
    @(negedge clk);
    seq_desc <= '0;
    seq_desc[MRM_D_NCO_INC_LSB+:MRM_NCO_W] <= inc;
    seq_desc[MRM_D_NCO_PHASE0_LSB+:MRM_NCO_W] <= phase0;
    frame_inc = longint'(inc);
    frame_phase0 = longint'(unsigned'(phase0));
    repeat (lead) @(negedge clk);
    for (int pair = 0; pair < pairs; pair++) begin
      int x[4];
      expected_t want;
      while (stall_percent > 0 && $urandom_range(
          0, 99
      ) < stall_percent) begin
        ing_valid <= 1'b0;
        @(negedge clk);
      end
      for (int lane = 0; lane < 4; lane++) x[lane] = random_sample(style);
      ing_valid <= 1'b1;
      ing_sof <= (pair == 0);
      ing_idx <= 20'(2 * pair);
      ing_i0 <= 9'(x[0]);
      ing_q0 <= 9'(x[1]);
      ing_i1 <= 9'(x[2]);
      ing_q1 <= 9'(x[3]);
      want.sof = (pair == 0);
      want.idx = (2 * pair) & ((1 << MRM_IDX_W) - 1);
      rotate(2 * pair, x[0], x[1], want.value[0], want.value[1]);
      rotate(2 * pair + 1, x[2], x[3], want.value[2], want.value[3]);
      expected.push_back(want);
      @(negedge clk);
      if (pair % 50000 == 49999) $display("derot:   %0d pairs sent", pair + 1);
    end
    ing_valid <= 1'b0;
    ing_sof   <= 1'b0;
    repeat (20) @(negedge clk);
    if (expected.size() != 0) fail($sformatf("%0d outputs missing", expected.size()));
    expected.delete();
    turns = (longint'(2 * pairs) * (frame_inc < 0 ? -frame_inc : frame_inc)) >>> 32;
    frames++;
  endtask

  initial begin
    void'($urandom(Seed));
    for (int k = 0; k <= 256; k++)
    cos_table[k] = int'($floor(255.0 * $cos(2.0 * 3.141592653589793 * k / 1024.0) + 0.5));
    errors = 0;
    compared = 0;
    frames = 0;
    rst_n = 1'b0;
    seq_desc = '0;
    ing_valid = 1'b0;
    ing_sof = 1'b0;
    ing_idx = '0;
    ing_i0 = '0;
    ing_q0 = '0;
    ing_i1 = '0;
    ing_q1 = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    $display("derot: random increments and phases");
    for (int round = 0; round < 20; round++) begin
      run_frame($urandom, $urandom, $urandom_range(50, 800), round % 2, (round % 3) * 15);
    end

    $display("derot: extreme increments");
    run_frame(32'h7FFF_FFFF, 32'hFFFF_FFFF, 300, 0, 0);
    run_frame(32'h8000_0000, 32'h0000_0001, 300, 1, 10);
    run_frame(32'h0000_0001, 32'hFFFF_F000, 3000, 0, 0);
    run_frame(32'hFFFF_FFFF, 32'h0000_0800, 3000, 0, 0);
    run_frame(0, $urandom, 200, 0, 0);

    $display("derot: -40 ppm over 20,000 cycles with stalls");
    run_frame(-PpmInc, $urandom, 20000, 0, 5);
    $display("derot:   %0d turns", turns);

    $display("derot: +40 ppm over %0d cycles", LongPairs);
    run_frame(PpmInc, $urandom, LongPairs, 0, 0);
    $display("derot:   %0d turns", turns);
    if (turns < 168) fail("long frame is shorter than 168 turns");

    $display("derot: reset in mid-frame, then a frame from the first cycle after it");
    fork
      run_frame($urandom, $urandom, 400, 0, 0);
      begin
        repeat (200) @(negedge clk);
        #0.3 rst_n = 1'b0;
      end
    join_any
    disable fork;
    frames--;
    ing_valid <= 1'b0;
    ing_sof   <= 1'b0;
    #0.2;
    if (rot_valid || rot_sof) fail("outputs not at reset values in reset");
    expected.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_frame(-PpmInc, $urandom, 500, 0, 0, 0);

    $display("derot: %0d frames, %0d samples compared, %0d errors", frames, compared, errors);
    if (errors == 0 && compared > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "derot unit test failed");
    end
    $finish;
  end

endmodule
