// Packet word count shared by the line ownership checker and its harness.
package qlb_fv_fh_ring_pkg;
  import qlb_fh_pkg::*;

  localparam int WORD_LANE_W = $clog2(KEEP_W);
  localparam int SPAN_W = PKT_LEN_W - WORD_LANE_W + 1;

  typedef logic [SPAN_W-1:0] span_t;

  // Words of a packet of len bytes
  function automatic span_t span_of(pkt_len_t len);
    return span_t'(len[PKT_LEN_W-1:WORD_LANE_W]) + span_t'(len[WORD_LANE_W-1:0] != '0);
  endfunction

endpackage
