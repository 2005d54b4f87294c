// Line buffer states and per-line records shared by the line buffer sub-units.
package hb_lb_pkg;

  import hb_pkg::*;

  // LINE STATES
  typedef enum logic [3:0] {
    LINE_FREE       = 4'd0,
    LINE_DECIDE     = 4'd1,
    LINE_WAIT_DATA  = 4'd2,
    LINE_REQUEST    = 4'd3,
    LINE_REQUESTED  = 4'd4,
    LINE_OWNED      = 4'd5,
    LINE_CLOSING    = 4'd6,
    LINE_EVICTING   = 4'd7,
    LINE_NC_WAIT    = 4'd8,
    LINE_NC_WRITING = 4'd9,
    LINE_NC_DONE    = 4'd10,
    LINE_FAILED     = 4'd11,
    LINE_LOST       = 4'd12,
    LINE_SNOOPED    = 4'd13
  } line_state_e;

  typedef line_state_e [NUM_LINES-1:0] line_state_vec_t;

  // WRITE REQUEST CLASSES
  localparam int unsigned WR_CLASS_WB = 0;  // WriteBack and Evict
  localparam int unsigned WR_CLASS_NC = 1;  // WriteNoSnoop
  localparam int unsigned WR_CLASS_COUNT = 2;

  // FIXED AT ALLOCATION
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [WIN_IDX_W-1:0]   window;
    logic                   coherent;
  } line_tag_t;

  typedef line_tag_t [NUM_LINES-1:0] line_tag_vec_t;
  typedef logic [NUM_LINES-1:0][LINE_BYTES-1:0] line_mask_vec_t;

  // PLACEMENT OF ONE PIECE
  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    logic                  is_new;
    logic [LINE_BYTES-1:0] span;
    line_tag_t             tag;
  } place_event_t;

endpackage
