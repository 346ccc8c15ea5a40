// Leading edge and fit anchor

module mrm_fp_edge (
    clk,
    rst_n,
    clear,
    in_valid,
    in_last,
    in_word,
    in_energy,
    start,
    anchor_en,
    thr,
    low_lag,
    peak_lag,
    block_max,
    rd_en,
    rd_addr,
    rd_data,
    done,
    found,
    lead_lag,
    anchor_lag
);

  `include "mrm_defs.vh"
  `include "mrm_fp_defs.vh"

  parameter integer WMAX = 1024;
  parameter integer WORD_W = 8;

  localparam integer PAR = MRM_FP_PAR;
  localparam integer WORDS = WMAX / PAR;
  localparam integer LAG_W = WORD_W + MRM_FP_PAR_LOG2;
  localparam integer ENERGY_W = MRM_FP_ENERGY_W;
  localparam integer BLOCKS = WORDS / MRM_FP_BLOCK_WORDS;
  localparam integer BLOCK_W = LAG_W - MRM_FP_BLOCK_LSB;
  localparam [MRM_FP_SLOT_W-1:0] LAST_SLOT = {MRM_FP_SLOT_W{1'b1}};

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FLAGS = 3'd1;
  localparam [2:0] ST_PICK = 3'd2;
  localparam [2:0] ST_FIRST = 3'd3;
  localparam [2:0] ST_SCAN = 3'd4;
  localparam [2:0] ST_LEAD = 3'd5;
  localparam [2:0] ST_ANCHOR = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_last;
  input wire [WORD_W-1:0] in_word;
  input wire [PAR*ENERGY_W-1:0] in_energy;
  input wire start;
  input wire anchor_en;
  input wire [ENERGY_W-1:0] thr;
  input wire [LAG_W-1:0] low_lag;
  input wire [LAG_W-1:0] peak_lag;
  input wire [BLOCKS*ENERGY_W-1:0] block_max;
  output wire rd_en;
  output wire [WORD_W-1:0] rd_addr;
  input wire [PAR*ENERGY_W-1:0] rd_data;
  output wire done;
  output wire found;
  output wire [LAG_W-1:0] lead_lag;
  output wire [LAG_W-1:0] anchor_lag;

  reg [2:0] state_q;
  reg [3*BLOCKS-1:0] block_flags_q;
  reg [BLOCKS-1:0] block_pick_q;
  reg [BLOCK_W-1:0] next_block_q;
  reg next_valid_q;
  reg scan_active_q;
  reg scan_second_q;
  reg [MRM_FP_SLOT_W-1:0] scan_count_q;
  reg scan_valid_s1;
  reg [WORD_W-1:0] scan_word_s1;
  reg scan_valid_s2;
  reg [WORD_W-1:0] scan_word_s2;
  reg [3*PAR-1:0] scan_flags_s2;
  reg [WMAX-1:0] above_q;
  reg [ENERGY_W-1:0] prev_top_q;
  reg descent_valid_s1;
  reg descent_last_s1;
  reg [WORD_W-1:0] descent_word_s1;
  reg [3*PAR-1:0] descent_flags_s1;
  reg [WMAX-1:0] descent_q;
  reg lead_start_q;
  reg anchor_start_q;
  reg done_q;
  wire [BLOCK_W-1:0] low_block;
  wire [WORD_W-1:0] scan_addr;
  wire scan_read;
  wire [PAR-1:0] scan_bits;
  wire lead_done;
  wire lead_found;
  wire anchor_done;
  // Unused, because the peak's own descent bit is always set
  /* verilator lint_off UNUSEDSIGNAL */
  wire anchor_found;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [BLOCK_W-1:0] first_block;
    input [BLOCKS-1:0] bits;
    integer i;
    begin
      first_block = {BLOCK_W{1'b0}};
      for (i = BLOCKS - 1; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          first_block = i[BLOCK_W-1:0];
        end
      end
    end
  endfunction

  assign low_block = low_lag[LAG_W-1:MRM_FP_BLOCK_LSB];

  // Sequence the search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      lead_start_q   <= 1'b0;
      anchor_start_q <= 1'b0;
      done_q         <= 1'b0;
    end else if (clear) begin
      state_q        <= ST_IDLE;
      lead_start_q   <= 1'b0;
      anchor_start_q <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      lead_start_q   <= 1'b0;
      anchor_start_q <= 1'b0;
      done_q         <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_FLAGS;
          end
        end
        ST_FLAGS: begin
          state_q <= ST_PICK;
        end
        ST_PICK: begin
          state_q <= ST_FIRST;
        end
        ST_FIRST: begin
          state_q <= ST_SCAN;
        end
        ST_SCAN: begin
          if (!scan_active_q && !scan_valid_s1 && !scan_valid_s2) begin
            lead_start_q <= 1'b1;
            state_q      <= ST_LEAD;
          end
        end
        ST_LEAD: begin
          if (lead_done && anchor_en) begin
            anchor_start_q <= 1'b1;
            state_q        <= ST_ANCHOR;
          end else if (lead_done) begin
            done_q  <= 1'b1;
            state_q <= ST_IDLE;
          end
        end
        ST_ANCHOR: begin
          if (anchor_done) begin
            done_q  <= 1'b1;
            state_q <= ST_IDLE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Pick the first block above THR
  /* verilator lint_off UNSIGNED */
  /* verilator lint_off CMPCONST */
  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      localparam [BLOCK_W-1:0] INDEX = block;

      always @(posedge clk) begin
        if (state_q == ST_FLAGS) begin
          block_flags_q[3*block+:3] <= split_flags(block_max[block*ENERGY_W+:ENERGY_W], thr);
        end
        if (state_q == ST_PICK) begin
          block_pick_q[block] <= above(block_flags_q[3*block+:3]) && (INDEX > low_block) &&
              (INDEX <= peak_lag[LAG_W-1:MRM_FP_BLOCK_LSB]);
        end
      end
    end
  endgenerate
  /* verilator lint_on CMPCONST */
  /* verilator lint_on UNSIGNED */

  always @(posedge clk) begin
    if (state_q == ST_FIRST) begin
      next_valid_q <= |block_pick_q;
      next_block_q <= first_block(block_pick_q);
    end
  end

  // Scan the start's and the picked block
  assign scan_read = scan_active_q;
  assign scan_addr = scan_second_q ? {next_block_q, scan_count_q} : {low_block, scan_count_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_second_q <= 1'b0;
      scan_count_q  <= {MRM_FP_SLOT_W{1'b0}};
      scan_valid_s1 <= 1'b0;
      scan_valid_s2 <= 1'b0;
    end else if (clear) begin
      scan_active_q <= 1'b0;
      scan_second_q <= 1'b0;
      scan_count_q  <= {MRM_FP_SLOT_W{1'b0}};
      scan_valid_s1 <= 1'b0;
      scan_valid_s2 <= 1'b0;
    end else begin
      if (state_q == ST_FIRST) begin
        scan_active_q <= 1'b1;
        scan_second_q <= 1'b0;
        scan_count_q  <= {MRM_FP_SLOT_W{1'b0}};
      end else if (scan_read) begin
        scan_count_q <= scan_count_q + 1'b1;
        if (scan_count_q == LAST_SLOT) begin
          scan_second_q <= 1'b1;
          scan_active_q <= !scan_second_q && next_valid_q;
        end
      end
      scan_valid_s1 <= scan_read;
      scan_valid_s2 <= scan_valid_s1;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < PAR; lane = lane + 1) begin : g_compare
      always @(posedge clk) begin
        scan_flags_s2[3*lane+:3] <= split_flags(rd_data[lane*ENERGY_W+:ENERGY_W], thr);
      end
      assign scan_bits[lane] = above(scan_flags_s2[3*lane+:3]);
    end
  endgenerate

  always @(posedge clk) begin
    scan_word_s1 <= scan_addr;
    scan_word_s2 <= scan_word_s1;
  end

  // Mark descents. A word's last lane is compared when the next word
  // arrives, and the window's last lag is always marked.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      descent_valid_s1 <= 1'b0;
      descent_last_s1  <= 1'b0;
    end else if (clear) begin
      descent_valid_s1 <= 1'b0;
      descent_last_s1  <= 1'b0;
    end else begin
      descent_valid_s1 <= in_valid;
      descent_last_s1  <= in_valid && in_last;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      prev_top_q <= in_energy[(PAR-1)*ENERGY_W+:ENERGY_W];
    end
    descent_word_s1 <= in_word;
    descent_flags_s1[3*(PAR-1)+:3] <= split_flags(in_energy[0+:ENERGY_W], prev_top_q);
  end

  generate
    for (lane = 0; lane < PAR - 1; lane = lane + 1) begin : g_descent
      always @(posedge clk) begin
        descent_flags_s1[3*lane+:3] <=
            split_flags(in_energy[(lane+1)*ENERGY_W+:ENERGY_W], in_energy[lane*ENERGY_W+:ENERGY_W]);
      end
    end
  endgenerate

  // Record lags above THR and descents
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          above_q[word*PAR+:PAR] <= {PAR{1'b0}};
        end else if (clear) begin
          above_q[word*PAR+:PAR] <= {PAR{1'b0}};
        end else if (scan_valid_s2 && scan_word_s2 == word) begin
          above_q[word*PAR+:PAR] <= scan_bits;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          descent_q[word*PAR+:PAR] <= {PAR{1'b0}};
        end else if (clear) begin
          descent_q[word*PAR+:PAR] <= {PAR{1'b0}};
        end else begin
          if (descent_valid_s1 && descent_word_s1 == word) begin
            descent_q[word*PAR+0] <= !above(descent_flags_s1[0+:3]);
            descent_q[word*PAR+1] <= !above(descent_flags_s1[3+:3]);
            descent_q[word*PAR+2] <= !above(descent_flags_s1[6+:3]);
            if (descent_last_s1) begin
              descent_q[word*PAR+3] <= 1'b1;
            end
          end
          if (descent_valid_s1 && descent_word_s1 == word + 1) begin
            descent_q[word*PAR+3] <= !above(descent_flags_s1[9+:3]);
          end
        end
      end
    end
  endgenerate

  mrm_fp_search #(
      .WMAX (WMAX),
      .LAG_W(LAG_W)
  ) lead_search (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (lead_start_q),
      .bitmap  (above_q),
      .low_lag (low_lag),
      .high_lag(peak_lag),
      .done    (lead_done),
      .found   (lead_found),
      .lag     (lead_lag)
  );

  mrm_fp_search #(
      .WMAX (WMAX),
      .LAG_W(LAG_W)
  ) anchor_search (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (anchor_start_q),
      .bitmap  (descent_q),
      .low_lag (lead_lag),
      .high_lag(peak_lag),
      .done    (anchor_done),
      .found   (anchor_found),
      .lag     (anchor_lag)
  );

  assign rd_en = scan_read;
  assign rd_addr = scan_addr;
  assign done = done_q;
  assign found = lead_found;

endmodule
