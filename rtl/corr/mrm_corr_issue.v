// Correlator task issue

// The open-pulse table keeps every pulse that still owes a task to some row.
// Each row walks the table with its own cursor. A row's candidate (its head
// task, readiness and start sample) is registered one cycle ahead for both
// outcomes of this cycle's choice, so the oldest-first choice never sees a
// stale head and one row can issue on consecutive cycles.
module mrm_corr_issue #(
    parameter LANES  = 128,
    parameter ROWS   = 8,
    parameter OPEN   = 128,
    parameter SWIN   = 256,
    parameter IDX_W  = 20,
    parameter ROW_W  = $clog2(ROWS),
    parameter KEY_W  = $clog2(SWIN) + 1,
    parameter INFO_W = 17
) (
    clk,
    rst_n,
    clear,
    run,
    row_count,
    wr_step,
    ev_valid,
    ev_ready,
    ev_data,
    empty,
    late,
    window_overrun,
    task_valid_s1,
    task_row_s1,
    task_start_s1,
    task_info_s2
);

  `include "mrm_defs.vh"

  localparam integer OPEN_W = $clog2(OPEN);
  localparam integer PTR_W = OPEN_W + 1;
  localparam integer LIM_W = IDX_W + 2;
  localparam integer NODES = 2 * ROWS - 1;
  localparam [31:0] PAIR = 32'd2;

  // Task info fields
  localparam integer INFO_NEG = 0;
  localparam integer INFO_FIRST = 1;
  localparam integer INFO_SEG1_LAST = 2;
  localparam integer INFO_PULSE_LSB = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire run;
  input wire [ROW_W:0] row_count;
  input wire wr_step;
  input wire ev_valid;
  output wire ev_ready;
  input wire [MRM_EV_W-1:0] ev_data;
  output wire empty;
  output reg late;
  output reg window_overrun;
  output reg task_valid_s1;
  output reg [ROW_W-1:0] task_row_s1;
  output reg [KEY_W-2:0] task_start_s1;
  output reg [INFO_W-1:0] task_info_s2;

  // Open-pulse table
  reg     [      IDX_W-1:0] pulse_pos       [0:OPEN-1];
  reg     [     INFO_W-1:0] pulse_info      [0:OPEN-1];
  reg     [      PTR_W-1:0] write_ptr_q;
  reg     [      PTR_W-1:0] retire_ptr_q;
  reg     [      IDX_W-1:0] wr_count_q;

  // Row state
  reg     [      PTR_W-1:0] cursor_q        [0:ROWS-1];
  reg     [      IDX_W-1:0] head_pos_q      [0:ROWS-1];
  reg     [      LIM_W-1:0] ready_limit_q   [0:ROWS-1];
  reg     [      LIM_W-1:0] keep_limit_q    [0:ROWS-1];
  reg     [       ROWS-1:0] cand_ready_q;
  reg     [       ROWS-1:0] cand_overrun_q;
  reg     [      KEY_W-1:0] cand_key_q      [0:ROWS-1];
  reg     [       ROWS-1:0] row_active_q;

  wire                      accept;
  wire    [      IDX_W-1:0] ev_pos;
  wire    [     INFO_W-1:0] ev_info;
  wire    [       ROWS-1:0] issue;
  wire    [       ROWS-1:0] at_retire;
  wire                      retire;
  wire    [      PTR_W-1:0] occupancy;

  // Choice tree, heap order with the rows as leaves
  wire    [      NODES-1:0] node_valid;
  // The order bit of the chosen key is not part of the window address
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [KEY_W*NODES-1:0] node_key;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ROW_W*NODES-1:0] node_row;

  reg     [     OPEN_W-1:0] task_slot_s1;
  reg     [     OPEN_W-1:0] selected_cursor;

  integer                   row;

  // Accept events
  assign occupancy = write_ptr_q - retire_ptr_q;
  assign ev_ready = run && (occupancy != OPEN[PTR_W-1:0]);
  assign accept = ev_valid && ev_ready;
  assign ev_pos = ev_data[MRM_EV_POS_LSB+:IDX_W];
  assign ev_info[INFO_NEG] = ev_data[MRM_EV_NEG_LSB];
  assign ev_info[INFO_FIRST] = ev_data[MRM_EV_CIR_FIRST_LSB];
  assign ev_info[INFO_SEG1_LAST] = ev_data[MRM_EV_SEG1_LAST_LSB];
  assign ev_info[INFO_W-1:INFO_PULSE_LSB] = ev_data[MRM_EV_PULSE_LSB+:INFO_W-INFO_PULSE_LSB];

  always @(posedge clk) begin
    if (accept) begin
      pulse_pos[write_ptr_q[OPEN_W-1:0]]  <= ev_pos;
      pulse_info[write_ptr_q[OPEN_W-1:0]] <= ev_info;
    end
  end

  // Retire a pulse once every active row has passed it
  genvar j;
  generate
    for (j = 0; j < ROWS; j = j + 1) begin : g_retire
      assign at_retire[j] = row_active_q[j] && (cursor_q[j] == retire_ptr_q);
    end
  endgenerate

  assign retire = (retire_ptr_q != write_ptr_q) && !(|at_retire);
  assign empty  = (retire_ptr_q == write_ptr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= {PTR_W{1'b0}};
      retire_ptr_q <= {PTR_W{1'b0}};
      wr_count_q   <= {IDX_W{1'b0}};
    end else if (clear) begin
      write_ptr_q  <= {PTR_W{1'b0}};
      retire_ptr_q <= {PTR_W{1'b0}};
      wr_count_q   <= {IDX_W{1'b0}};
    end else begin
      if (accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (retire) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
      if (wr_step) begin
        wr_count_q <= wr_count_q + PAIR[IDX_W-1:0];
      end
    end
  end

  // Flag late events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late <= 1'b0;
    end else begin
      late <= accept && !clear && (ev_pos < wr_count_q);
    end
  end

  // Candidate of every row for the next cycle. The keep limit assumes two
  // more pairs are written before a chosen head reads its samples, so an
  // overrun is flagged before any task reads an overwritten sample.
  generate
    for (j = 0; j < ROWS; j = j + 1) begin : g_row
      localparam [31:0] READY_START = -(LANES * (j + 1));
      localparam [31:0] KEEP_START = 4 - SWIN - LANES * j;
      localparam [31:0] ROW_OFFSET = LANES * j;

      wire [PTR_W-1:0] next_cursor;
      wire             stay_valid;
      wire             step_valid;
      wire [IDX_W-1:0] stay_pos;
      wire [IDX_W-1:0] step_pos;
      wire [IDX_W-1:0] head_pos_d;
      wire             stay_ready;
      wire             step_ready;
      wire             stay_overrun;
      wire             step_overrun;

      assign next_cursor = cursor_q[j] + 1'b1;

      // Keep the head
      assign stay_valid = (cursor_q[j] != write_ptr_q) || accept;
      assign stay_pos = (cursor_q[j] == write_ptr_q) ? ev_pos : head_pos_q[j];
      assign stay_ready = stay_valid && ($signed({2'b00, stay_pos}) <= $signed(ready_limit_q[j]));
      assign stay_overrun = stay_valid && ($signed({2'b00, stay_pos}) < $signed(keep_limit_q[j]));

      // Step to the next pulse
      assign step_valid = (next_cursor != write_ptr_q) || accept;
      assign step_pos = (next_cursor == write_ptr_q) ? ev_pos : pulse_pos[next_cursor[OPEN_W-1:0]];
      assign step_ready = step_valid && ($signed({2'b00, step_pos}) <= $signed(ready_limit_q[j]));
      assign step_overrun = step_valid && ($signed({2'b00, step_pos}) < $signed(keep_limit_q[j]));

      assign head_pos_d = issue[j] ? step_pos : stay_pos;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cursor_q[j]       <= {PTR_W{1'b0}};
          head_pos_q[j]     <= {IDX_W{1'b0}};
          ready_limit_q[j]  <= READY_START[LIM_W-1:0];
          keep_limit_q[j]   <= KEEP_START[LIM_W-1:0];
          cand_ready_q[j]   <= 1'b0;
          cand_overrun_q[j] <= 1'b0;
          cand_key_q[j]     <= {KEY_W{1'b0}};
          row_active_q[j]   <= 1'b0;
        end else if (clear) begin
          cursor_q[j]       <= {PTR_W{1'b0}};
          head_pos_q[j]     <= {IDX_W{1'b0}};
          ready_limit_q[j]  <= READY_START[LIM_W-1:0];
          keep_limit_q[j]   <= KEEP_START[LIM_W-1:0];
          cand_ready_q[j]   <= 1'b0;
          cand_overrun_q[j] <= 1'b0;
          cand_key_q[j]     <= {KEY_W{1'b0}};
          row_active_q[j]   <= (j < row_count);
        end else begin
          if (issue[j]) begin
            cursor_q[j] <= next_cursor;
          end
          head_pos_q[j] <= head_pos_d;
          if (wr_step) begin
            ready_limit_q[j] <= ready_limit_q[j] + PAIR[LIM_W-1:0];
            keep_limit_q[j]  <= keep_limit_q[j] + PAIR[LIM_W-1:0];
          end
          cand_ready_q[j] <= row_active_q[j] && (issue[j] ? step_ready : stay_ready);
          cand_overrun_q[j] <= row_active_q[j] && (issue[j] ? step_overrun : stay_overrun);
          cand_key_q[j] <= head_pos_d[KEY_W-1:0] + ROW_OFFSET[KEY_W-1:0];
        end
      end

      // Leaves of the choice tree
      assign node_valid[ROWS-1+j] = cand_ready_q[j];
      assign node_key[KEY_W*(ROWS-1+j)+:KEY_W] = cand_key_q[j];
      assign node_row[ROW_W*(ROWS-1+j)+:ROW_W] = j;
    end
  endgenerate

  // Pick the oldest ready task. Keys of ready tasks lie within one sample
  // window, so the sign of their difference orders them.
  generate
    for (j = 0; j < ROWS - 1; j = j + 1) begin : g_node
      wire [KEY_W-1:0] left_key;
      wire [KEY_W-1:0] right_key;
      wire [KEY_W-1:0] difference;
      wire             take_right;

      assign left_key = node_key[KEY_W*(2*j+1)+:KEY_W];
      assign right_key = node_key[KEY_W*(2*j+2)+:KEY_W];
      assign difference = right_key - left_key;
      assign take_right = node_valid[2*j+2] && (!node_valid[2*j+1] || difference[KEY_W-1]);

      assign node_valid[j] = node_valid[2*j+1] || node_valid[2*j+2];
      assign node_key[KEY_W*j+:KEY_W] = take_right ? right_key : left_key;
      assign node_row[ROW_W*j+:ROW_W] = take_right ? node_row[ROW_W*(2*j+2)+:ROW_W] :
          node_row[ROW_W*(2*j+1)+:ROW_W];
    end

    for (j = 0; j < ROWS; j = j + 1) begin : g_issue
      assign issue[j] = run && node_valid[0] && (node_row[ROW_W-1:0] == j);
    end
  endgenerate

  always @(*) begin
    selected_cursor = cursor_q[0][OPEN_W-1:0];
    for (row = 1; row < ROWS; row = row + 1) begin
      if (node_row[ROW_W-1:0] == row[ROW_W-1:0]) begin
        selected_cursor = cursor_q[row][OPEN_W-1:0];
      end
    end
  end

  // Register the issued task
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_valid_s1 <= 1'b0;
    end else begin
      task_valid_s1 <= !clear && run && node_valid[0];
    end
  end

  always @(posedge clk) begin
    task_row_s1   <= node_row[ROW_W-1:0];
    task_start_s1 <= node_key[KEY_W-2:0];
    task_slot_s1  <= selected_cursor;
    task_info_s2  <= pulse_info[task_slot_s1];
  end

  // Flag heads that the writer has reached
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_overrun <= 1'b0;
    end else begin
      window_overrun <= !clear && run && (|cand_overrun_q);
    end
  end

endmodule
