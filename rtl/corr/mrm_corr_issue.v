// Correlator task issue

module mrm_corr_issue #(
    parameter LANES  = 128,
    parameter ROWS   = 8,
    parameter OPEN   = 128,
    parameter SWIN   = 256,
    parameter IDX_W  = 20,
    parameter ROW_W  = $clog2(ROWS),
    parameter KEY_W  = $clog2(SWIN) + 1,
    parameter INFO_W = 17,
    parameter COPIES = 1
) (
    clk,
    rst_n,
    clear,
    run,
    place,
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
    task_wb_s1,
    task_info_s2
);

  `include "mrm_defs.vh"

  localparam integer OPEN_W = $clog2(OPEN);
  localparam integer PTR_W = OPEN_W + 1;
  localparam integer LIM_W = IDX_W + 2;
  localparam [31:0] PAIR = 32'd2;
  localparam [31:0] SKIP = 32'd2;
  localparam integer PAIRS = ROWS * (ROWS - 1) / 2;
  localparam integer WB_GAP = (LANES > MRM_FP_PAR) ? LANES / MRM_FP_PAR : 1;
  localparam integer WAIT_W = $clog2(WB_GAP) + 1;
  localparam [31:0] WB_WAIT = WB_GAP - 1;

  // Task info fields
  localparam integer INFO_NEG = 0;
  localparam integer INFO_FIRST = 1;
  localparam integer INFO_SEG1_LAST = 2;
  localparam integer INFO_PULSE_LSB = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire run;
  input wire place;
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
  output reg [COPIES*(KEY_W-1)-1:0] task_start_s1;
  output reg task_wb_s1;
  output reg [INFO_W-1:0] task_info_s2;

  // Open-pulse table, every pulse that still owes a task to some row
  reg     [     IDX_W-1:0] pulse_pos       [0:OPEN-1];
  reg     [    INFO_W-1:0] pulse_info      [0:OPEN-1];
  reg     [     PTR_W-1:0] write_ptr_q;
  reg     [     PTR_W-1:0] retire_ptr_q;
  reg     [     IDX_W-1:0] wr_count_q;

  // Row state, each row walking the table with its own cursor
  reg     [     PTR_W-1:0] cursor_q        [0:ROWS-1];
  reg     [     IDX_W-1:0] head_pos_q      [0:ROWS-1];
  reg     [     IDX_W-1:0] next_pos_q      [0:ROWS-1];
  reg     [     IDX_W-1:0] skip_pos_q      [0:ROWS-1];
  reg     [      ROWS-1:0] stepped_q;
  reg     [     LIM_W-1:0] ready_limit_q   [0:ROWS-1];
  reg     [     LIM_W-1:0] keep_limit_q    [0:ROWS-1];
  reg     [      ROWS-1:0] cand_ready_q;
  reg     [      ROWS-1:0] cand_overrun_q;
  reg     [      ROWS-1:0] row_active_q;
  reg     [      ROWS-1:0] head_wb_q;
  reg     [      ROWS-1:0] next_wb_q;
  reg     [      ROWS-1:0] skip_wb_q;
  wire    [KEY_W*ROWS-1:0] head_key;
  wire    [KEY_W*ROWS-1:0] next_key;

  // Pair order
  reg     [     PAIRS-1:0] low_first_q;

  // Write-back spacing
  reg     [    WAIT_W-1:0] wb_wait_q;
  reg                      wb_hold_q;
  wire    [    WAIT_W-1:0] wb_wait_d;
  wire                     wb_issue;

  wire                     accept;
  wire    [     IDX_W-1:0] ev_pos;
  wire    [    INFO_W-1:0] ev_info;
  wire    [      ROWS-1:0] eligible;
  wire    [      ROWS-1:0] issue;
  wire    [      ROWS-1:0] at_retire;
  wire                     retire;
  wire    [     PTR_W-1:0] occupancy;

  reg     [    OPEN_W-1:0] task_slot_s1;
  reg     [     ROW_W-1:0] selected_row;
  reg     [     KEY_W-2:0] selected_start;
  reg     [    OPEN_W-1:0] selected_cursor;

  integer                  row;
  integer                  slot;

  // Accept events
  assign occupancy = write_ptr_q - retire_ptr_q;
  assign ev_ready = run && (occupancy != OPEN[PTR_W-1:0]);
  assign accept = ev_valid && ev_ready;
  assign ev_pos = ev_data[MRM_EV_POS_LSB+:IDX_W];
  assign ev_info[INFO_NEG] = ev_data[MRM_EV_NEG_LSB] && !clear;
  assign ev_info[INFO_FIRST] = ev_data[MRM_EV_CIR_FIRST_LSB];
  assign ev_info[INFO_SEG1_LAST] = ev_data[MRM_EV_SEG1_LAST_LSB] && place;
  assign ev_info[INFO_W-1:INFO_PULSE_LSB] = ev_data[MRM_EV_PULSE_LSB+:INFO_W-INFO_PULSE_LSB];

  // Drop every polarity at a job end. An event taken in the clear cycle is
  // still written after the clear, but without its polarity, because the
  // pointers restart and the entry is never used.
  always @(posedge clk) begin
    if (clear) begin
      for (slot = 0; slot < OPEN; slot = slot + 1) begin
        pulse_info[slot][INFO_NEG] <= 1'b0;
      end
    end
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

  // Candidates of every row. The head pulse and the next pulse are held in
  // registers so that one row can issue on consecutive cycles.
  generate
    for (j = 0; j < ROWS; j = j + 1) begin : g_row
      localparam [31:0] READY_START = -(LANES * (j + 1));
      localparam [31:0] KEEP_START = 4 - SWIN - LANES * j;
      localparam [31:0] ROW_OFFSET = LANES * j;

      wire [PTR_W-1:0] next_cursor;
      wire [PTR_W-1:0] skip_cursor;
      wire             head_from_event;
      wire             next_from_event;
      wire             skip_from_event;
      wire             stay_valid;
      wire             step_valid;
      wire [IDX_W-1:0] stay_pos;
      wire [IDX_W-1:0] step_pos;
      wire [IDX_W-1:0] next_pos;
      wire [IDX_W-1:0] head_pos_d;
      wire             next_wb;
      wire             stay_wb;
      wire             step_wb;
      wire             head_due;
      wire             next_due;
      wire             stay_ready;
      wire             step_ready;
      wire             stay_overrun;
      wire             step_overrun;

      assign next_cursor = cursor_q[j] + 1'b1;
      assign skip_cursor = cursor_q[j] + SKIP[PTR_W-1:0];
      assign head_from_event = (cursor_q[j] == write_ptr_q);
      assign next_from_event = (next_cursor == write_ptr_q);
      assign skip_from_event = (skip_cursor == write_ptr_q);
      assign next_pos = stepped_q[j] ? skip_pos_q[j] : next_pos_q[j];
      assign next_wb = stepped_q[j] ? skip_wb_q[j] : next_wb_q[j];

      // Keep the head
      assign stay_valid = !head_from_event || accept;
      assign stay_pos = head_from_event ? ev_pos : head_pos_q[j];
      assign stay_wb = head_from_event ? ev_info[INFO_SEG1_LAST] : head_wb_q[j];
      assign stay_overrun = stay_valid && ($signed({2'b00, stay_pos}) < $signed(keep_limit_q[j]));

      // Step to the next pulse
      assign step_valid = !next_from_event || accept;
      assign step_pos = next_from_event ? ev_pos : next_pos;
      assign step_wb = next_from_event ? ev_info[INFO_SEG1_LAST] : next_wb;
      assign step_overrun = step_valid && ($signed({2'b00, step_pos}) < $signed(keep_limit_q[j]));

      // A head taken from the event bus is held back for one cycle, because
      // its age bits are formed from the registered head in the next cycle.
      // Only a late event could be ready that early.
      assign head_due = $signed({2'b00, head_pos_q[j]}) <= $signed(ready_limit_q[j]);
      assign next_due = $signed({2'b00, next_pos}) <= $signed(ready_limit_q[j]);
      assign stay_ready = !head_from_event && head_due;
      assign step_ready = !next_from_event && next_due;

      assign head_pos_d = issue[j] ? step_pos : stay_pos;

      assign head_key[KEY_W*j+:KEY_W] = head_pos_q[j][KEY_W-1:0] + ROW_OFFSET[KEY_W-1:0];
      assign next_key[KEY_W*j+:KEY_W] = next_pos[KEY_W-1:0] + ROW_OFFSET[KEY_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cursor_q[j]       <= {PTR_W{1'b0}};
          head_pos_q[j]     <= {IDX_W{1'b0}};
          next_pos_q[j]     <= {IDX_W{1'b0}};
          skip_pos_q[j]     <= {IDX_W{1'b0}};
          stepped_q[j]      <= 1'b0;
          ready_limit_q[j]  <= READY_START[LIM_W-1:0];
          keep_limit_q[j]   <= KEEP_START[LIM_W-1:0];
          cand_ready_q[j]   <= 1'b0;
          cand_overrun_q[j] <= 1'b0;
          row_active_q[j]   <= 1'b0;
          head_wb_q[j]      <= 1'b0;
          next_wb_q[j]      <= 1'b0;
          skip_wb_q[j]      <= 1'b0;
        end else if (clear) begin
          cursor_q[j]       <= {PTR_W{1'b0}};
          head_pos_q[j]     <= {IDX_W{1'b0}};
          next_pos_q[j]     <= {IDX_W{1'b0}};
          skip_pos_q[j]     <= {IDX_W{1'b0}};
          stepped_q[j]      <= 1'b0;
          ready_limit_q[j]  <= READY_START[LIM_W-1:0];
          keep_limit_q[j]   <= KEEP_START[LIM_W-1:0];
          cand_ready_q[j]   <= 1'b0;
          cand_overrun_q[j] <= 1'b0;
          row_active_q[j]   <= (j < row_count);
          head_wb_q[j]      <= 1'b0;
          next_wb_q[j]      <= 1'b0;
          skip_wb_q[j]      <= 1'b0;
        end else begin
          if (issue[j]) begin
            cursor_q[j] <= next_cursor;
          end
          head_pos_q[j] <= head_pos_d;
          next_pos_q[j] <= step_pos;
          stepped_q[j] <= issue[j];

          // Follow the write-back flag of the head
          head_wb_q[j] <= issue[j] ? step_wb : stay_wb;
          next_wb_q[j] <= step_wb;

          // Fetch the pulse after the next one. It is read every cycle, so
          // synthesis cannot share one table read between the rows and put
          // it behind the choice.
          skip_pos_q[j] <= skip_from_event ? ev_pos : pulse_pos[skip_cursor[OPEN_W-1:0]];
          skip_wb_q[j] <= skip_from_event ? ev_info[INFO_SEG1_LAST] :
              pulse_info[skip_cursor[OPEN_W-1:0]][INFO_SEG1_LAST];
          if (wr_step) begin
            ready_limit_q[j] <= ready_limit_q[j] + PAIR[LIM_W-1:0];
            keep_limit_q[j]  <= keep_limit_q[j] + PAIR[LIM_W-1:0];
          end
          cand_ready_q[j]   <= row_active_q[j] && (issue[j] ? step_ready : stay_ready);
          cand_overrun_q[j] <= row_active_q[j] && (issue[j] ? step_overrun : stay_overrun);
        end
      end
    end
  endgenerate

  // Age bit of each pair of rows, set when the lower row goes first. Keys of
  // ready tasks lie within one sample window, so the sign of their
  // difference orders them. Equal keys go to the lower row. The bits are
  // formed a cycle ahead for every outcome of the current choice, so the
  // choice itself reads only registered ready and age bits.
  genvar k;
  generate
    for (j = 0; j < ROWS; j = j + 1) begin : g_low
      for (k = j + 1; k < ROWS; k = k + 1) begin : g_high
        localparam integer BIT = j * ROWS - j * (j + 1) / 2 + k - j - 1;

        wire [KEY_W-1:0] stay_difference;
        wire [KEY_W-1:0] low_step_difference;
        wire [KEY_W-1:0] high_step_difference;
        wire             first_d;

        assign stay_difference = head_key[KEY_W*k+:KEY_W] - head_key[KEY_W*j+:KEY_W];
        assign low_step_difference = head_key[KEY_W*k+:KEY_W] - next_key[KEY_W*j+:KEY_W];
        assign high_step_difference = next_key[KEY_W*k+:KEY_W] - head_key[KEY_W*j+:KEY_W];

        assign first_d = issue[j] ? !low_step_difference[KEY_W-1] :
            issue[k] ? !high_step_difference[KEY_W-1] : !stay_difference[KEY_W-1];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            low_first_q[BIT] <= 1'b0;
          end else begin
            low_first_q[BIT] <= first_d;
          end
        end
      end
    end

    // Issue a ready row that goes before every other ready row
    for (j = 0; j < ROWS; j = j + 1) begin : g_issue
      wire [ROWS-1:0] beaten;

      for (k = 0; k < ROWS; k = k + 1) begin : g_rival
        if (k < j) begin : g_lower
          localparam integer BIT = k * ROWS - k * (k + 1) / 2 + j - k - 1;
          assign beaten[k] = eligible[k] && low_first_q[BIT];
        end else if (k > j) begin : g_higher
          localparam integer BIT = j * ROWS - j * (j + 1) / 2 + k - j - 1;
          assign beaten[k] = eligible[k] && !low_first_q[BIT];
        end else begin : g_self
          assign beaten[k] = 1'b0;
        end
      end

      assign issue[j] = run && eligible[j] && !(|beaten);
    end
  endgenerate

  // Hold a write-back task until the one issued before is WB_GAP cycles old,
  // the time fp takes for a row. Its row waits with the task while the other
  // rows go on issuing. At full size a legal event stream never meets the
  // hold, and a stream that backs up past the sample window ends in OVERRUN.
  // A job end leaves the wait running, so the spacing holds across jobs.
  assign eligible = cand_ready_q & ~({ROWS{wb_hold_q}} & head_wb_q);
  assign wb_issue = |(issue & head_wb_q);
  assign wb_wait_d = wb_issue ? WB_WAIT[WAIT_W-1:0] : wb_wait_q - {{(WAIT_W - 1) {1'b0}}, |wb_wait_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_wait_q <= {WAIT_W{1'b0}};
      wb_hold_q <= 1'b0;
    end else begin
      wb_wait_q <= wb_wait_d;
      wb_hold_q <= |wb_wait_d;
    end
  end

  // Select the issued row
  always @(*) begin
    selected_row    = {ROW_W{1'b0}};
    selected_start  = {(KEY_W - 1) {1'b0}};
    selected_cursor = {OPEN_W{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      if (issue[row]) begin
        selected_row    = selected_row | row[ROW_W-1:0];
        selected_start  = selected_start | head_key[KEY_W*row+:KEY_W-1];
        selected_cursor = selected_cursor | cursor_q[row][OPEN_W-1:0];
      end
    end
  end

  // Register the issued task
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      task_valid_s1 <= 1'b0;
    end else begin
      task_valid_s1 <= !clear && (|issue);
    end
  end

  always @(posedge clk) begin
    task_row_s1  <= selected_row;
    task_wb_s1   <= wb_issue;
    task_slot_s1 <= selected_cursor;
    task_info_s2 <= pulse_info[task_slot_s1];
  end

  // Copy the start for each group of sample banks
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_start
      always @(posedge clk) begin
        task_start_s1[(KEY_W-1)*copy+:KEY_W-1] <= selected_start;
      end
    end
  endgenerate

  // Flag heads that the writer has reached
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_overrun <= 1'b0;
    end else begin
      window_overrun <= !clear && run && (|cand_overrun_q);
    end
  end

endmodule
