// DMA testbench helpers

package mrm_dma_tb_pkg;

  // Write segments of one job, in the order the specification lists them
  localparam int SEG_RECORD = 0;
  localparam int SEG_SNAP = 1;
  localparam int SEG_SNAP_TRAILER = 2;
  localparam int SEG_MET = 3;
  localparam int SEG_MET_TRAILER = 4;
  localparam int SEGMENTS = 5;

  localparam int REC_BEATS = 8;
  localparam int MET_BEATS = 128;
  localparam int MET_SPAN_BEATS_MAX = 16;
  localparam int MET_BEATS_MAX = MET_BEATS + MET_SPAN_BEATS_MAX;
  localparam int CIR_W = 26;

  localparam logic [7:0] TRAILER_MARK = 8'hA5;

  function automatic string segment_name(int seg);
    case (seg)
      SEG_RECORD: return "record";
      SEG_SNAP: return "snapshot";
      SEG_SNAP_TRAILER: return "snapshot trailer";
      SEG_MET: return "metrics";
      default: return "metrics trailer";
    endcase
  endfunction

  // Map a segment to the error kind of DMA_ERR_INFO
  function automatic logic [1:0] segment_kind(int seg);
    case (seg)
      SEG_RECORD: return 2'd0;
      SEG_SNAP, SEG_SNAP_TRAILER: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Fold a record into the key that selects its CIR and metrics pattern
  function automatic logic [63:0] record_key(logic [511:0] data);
    logic [63:0] key;
    key = 64'h0;
    for (int beat = 0; beat < REC_BEATS; beat++) key = mix64(key ^ data[64*beat+:64]);
    return key;
  endfunction

  // Return one CIR component. The two extremes come up often so that sign
  // extension into bits 31:26 is exercised on every snapshot.
  function automatic logic [CIR_W-1:0] cir_value(logic [63:0] key, int lag, bit quadrature);
    logic [63:0] hash;
    hash = mix64(key ^ {31'd0, lag[31:0], quadrature});
    case (hash[63:60])
      4'd0: return 26'h200_0000;
      4'd1: return 26'h1FF_FFFF;
      default: return hash[CIR_W-1:0];
    endcase
  endfunction

  function automatic logic [63:0] snap_beat(logic [63:0] key, int lag);
    logic [CIR_W-1:0] i_value;
    logic [CIR_W-1:0] q_value;
    i_value = cir_value(key, lag, 1'b0);
    q_value = cir_value(key, lag, 1'b1);
    return {{(32 - CIR_W) {q_value[CIR_W-1]}}, q_value, {(32 - CIR_W) {i_value[CIR_W-1]}}, i_value};
  endfunction

  function automatic logic [63:0] met_beat(logic [63:0] key, int index);
    return mix64(key ^ 64'h5A5A_0000_0000_0000 ^ 64'(index));
  endfunction

  function automatic logic [63:0] trailer_beat(logic [15:0] seq, bit error, int beats);
    return {beats[31:0], TRAILER_MARK, 7'd0, error, seq};
  endfunction

  // One record taken by the DMA and everything it must write for it
  class dma_job;
    int uid;
    logic [511:0] data;
    logic [15:0] seq;
    logic [63:0] key;
    bit snap;
    bit met;
    int met_beats;
    int window;
    int slot;
    logic [63:0] seg_base[SEGMENTS];
    int seg_total[SEGMENTS];
    int seg_issued[SEGMENTS];
    int seg_responded[SEGMENTS];
    bit seg_error[SEGMENTS];
    longint seg_done_cycle[SEGMENTS];
    bit complete;
    bit advance_late;

    function new(int uid_value, logic [511:0] data_value, bit snap_value, bit met_value,
                 int window_value, logic [63:0] ring_address, logic [63:0] snap_address,
                 logic [63:0] met_address, int slot_value, int span_beats_value);
      uid = uid_value;
      data = data_value;
      seq = data_value[15:0];
      key = record_key(data_value);
      snap = snap_value;
      met = met_value;
      met_beats = MET_BEATS + span_beats_value;
      window = window_value;
      slot = slot_value;
      seg_base[SEG_RECORD] = ring_address;
      seg_base[SEG_SNAP] = snap_address;
      seg_base[SEG_SNAP_TRAILER] = snap_address + 64'(8 * window_value);
      seg_base[SEG_MET] = met_address;
      seg_base[SEG_MET_TRAILER] = met_address + 64'(8 * met_beats);
      seg_total[SEG_RECORD] = REC_BEATS;
      seg_total[SEG_SNAP] = snap ? window_value : 0;
      seg_total[SEG_SNAP_TRAILER] = snap ? 1 : 0;
      seg_total[SEG_MET] = met ? met_beats : 0;
      seg_total[SEG_MET_TRAILER] = met ? 1 : 0;
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        seg_issued[seg] = 0;
        seg_responded[seg] = 0;
        seg_error[seg] = 1'b0;
        seg_done_cycle[seg] = -1;
      end
      complete = 1'b0;
      advance_late = 1'b0;
    endfunction

    function bit all_issued(int seg);
      return seg_issued[seg] >= seg_total[seg];
    endfunction

    function bit all_responded(int seg);
      return seg_responded[seg] >= seg_total[seg];
    endfunction

    function logic [63:0] expected_beat(int seg, int index);
      case (seg)
        SEG_RECORD: return data[64*index+:64];
        SEG_SNAP: return snap_beat(key, index);
        SEG_SNAP_TRAILER: return trailer_beat(seq, seg_error[SEG_SNAP], seg_total[SEG_SNAP]);
        SEG_MET: return met_beat(key, index);
        default: return trailer_beat(seq, seg_error[SEG_MET], seg_total[SEG_MET]);
      endcase
    endfunction
  endclass

endpackage
