// Tracker entry layout and helpers shared by the tracker and its checker.
package hb_tracker_pkg;
  import hb_pkg::*;

  // ENTRY
  typedef struct packed {
    logic                  valid;
    logic [PORT_IDX_W-1:0] port;
    logic [AXI_ID_W-1:0]   id;
    logic                  strict;
    logic [BQ_IDX_W-1:0]   bq;            // B entry of its burst
    logic [LINE_IDX_W-1:0] line;
    logic [LINE_OFS_W-1:0] byte_lo;
    logic [LINE_OFS_W-1:0] byte_hi;
    logic                  data_done;
    logic                  burst_err;
    logic                  poisoned;
    logic                  rack_pending;  // ready when its line became owned
  } trk_entry_t;

  typedef logic [NUM_TRK-1:0] trk_vec_t;

  // LOWEST SET BIT
  function automatic logic [TRK_IDX_W-1:0] trk_lowest_set(input trk_vec_t vec);
    logic [TRK_IDX_W-1:0] index;
    index = '0;
    for (int unsigned i = NUM_TRK; i > 0; i--) begin
      if (vec[i-1]) index = TRK_IDX_W'(i - 1);
    end
    return index;
  endfunction

endpackage
