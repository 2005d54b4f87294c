// Shared parameters and types of the I/O-coherent bridge.

// SIZE OVERRIDES
// Reduced builds for layout and formal proofs set these on the command line.
`ifndef HB_NUM_LINES
`define HB_NUM_LINES 32
`endif
`ifndef HB_NUM_TRK
`define HB_NUM_TRK 32
`endif
`ifndef HB_NUM_WINDOWS
`define HB_NUM_WINDOWS 16
`endif
`ifndef HB_NUM_RD_SLOTS
`define HB_NUM_RD_SLOTS 16
`endif
`ifndef HB_AXI_ID_W
`define HB_AXI_ID_W 4
`endif
`ifndef HB_WBUF_DEPTH
`define HB_WBUF_DEPTH 16
`endif

package hb_pkg;

  // Every unit uses only part of the shared parameters
  // verilator lint_off UNUSEDPARAM

  // SIZES
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned PORT_IDX_W = 1;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned AXI_ID_W = `HB_AXI_ID_W;
  localparam int unsigned AXI_NUM_IDS = 2 ** AXI_ID_W;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned ACE_DATA_W = 128;
  localparam int unsigned ACE_STRB_W = ACE_DATA_W / 8;
  localparam int unsigned ACE_ID_W = 6;
  localparam int unsigned ACE_IDX_W = ACE_ID_W - 1;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFS_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFS_W;
  localparam int unsigned WORDS_PER_LINE = LINE_BYTES / ACE_STRB_W;
  localparam int unsigned WORD_IDX_W = 2;

  localparam int unsigned NUM_LINES = `HB_NUM_LINES;
  localparam int unsigned LINE_IDX_W = $clog2(NUM_LINES);
  localparam int unsigned NUM_TRK = `HB_NUM_TRK;
  localparam int unsigned TRK_IDX_W = $clog2(NUM_TRK);
  localparam int unsigned RAM_DEPTH = NUM_LINES * WORDS_PER_LINE;
  localparam int unsigned RAM_ADDR_W = LINE_IDX_W + WORD_IDX_W;

  localparam int unsigned NUM_WINDOWS = `HB_NUM_WINDOWS;
  localparam int unsigned WIN_IDX_W = $clog2(NUM_WINDOWS);
  localparam int unsigned PAGE_W = ADDR_W - 12;
  localparam int unsigned EPOCH_W = 8;

  localparam int unsigned NUM_RD_SLOTS = `HB_NUM_RD_SLOTS;
  localparam int unsigned RD_SLOT_W = $clog2(NUM_RD_SLOTS);

  // The owed-beat limit is the AW acceptance rule of a port. The placed-ahead
  // limit bounds the line buffers that a port whose device stops sending data
  // can hold. They are separate limits that happen to share a value.
  localparam int unsigned OWED_BEATS_MAX = 16;  // W beats owed to accepted AWs
  localparam int unsigned AHEAD_BEATS_MAX = 16;  // placed beats waiting for data
  localparam int unsigned WBUF_DEPTH = `HB_WBUF_DEPTH;

  // The bursts of one ordered non-coherent stream go out one WriteNoSnoop
  // round trip at a time, so an apply waits for every non-coherent burst of
  // an affected port in turn. Two round trips fit the apply budget beside the
  // coherent chain. A burst in decode counts, because a quiesce does not
  // stop it.
  localparam int unsigned NC_BURSTS_MAX = 2;  // non-coherent bursts per port, decode to retire

  // A port reserves a B entry at every AW handshake. While its bursts finish
  // in acceptance order and BREADY is high, a port holds at most NUM_TRK + 7
  // bursts: one in decode, five in the W burst FIFO and W consumer, one per
  // tracker entry and one whose B is being presented, so the queue never
  // stops AW and one entry is spare. A burst that finishes ahead of an older
  // one keeps its entry until the older B leaves, which can stop AW.
  localparam int unsigned BQ_DEPTH = NUM_TRK + 8;
  localparam int unsigned BQ_IDX_W = $clog2(BQ_DEPTH);

  localparam int unsigned OWN_LIMIT_MAX = NUM_LINES;
  localparam int unsigned READ_LIMIT_MAX = NUM_RD_SLOTS;
  localparam int unsigned WRITE_LIMIT_MAX = NUM_LINES;
  localparam int unsigned LIMIT_W = 6;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // AXI AND ACE ENCODINGS
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10,
    BURST_RSVD  = 2'b11
  } axi_burst_e;

  localparam logic [3:0] ARSNOOP_READ_NO_SNOOP = 4'b0000;
  localparam logic [3:0] ARSNOOP_READ_ONCE = 4'b0000;
  localparam logic [3:0] ARSNOOP_READ_UNIQUE = 4'b0111;
  localparam logic [3:0] ARSNOOP_MAKE_UNIQUE = 4'b1100;
  localparam logic [2:0] AWSNOOP_WRITE_NO_SNOOP = 3'b000;
  localparam logic [2:0] AWSNOOP_WRITE_BACK = 3'b011;
  localparam logic [2:0] AWSNOOP_EVICT = 3'b100;

  localparam logic [3:0] ACSNOOP_READ_ONCE = 4'b0000;
  localparam logic [3:0] ACSNOOP_READ_SHARED = 4'b0001;
  localparam logic [3:0] ACSNOOP_READ_CLEAN = 4'b0010;
  localparam logic [3:0] ACSNOOP_READ_NOT_SHARED_DIRTY = 4'b0011;
  localparam logic [3:0] ACSNOOP_READ_UNIQUE = 4'b0111;
  localparam logic [3:0] ACSNOOP_CLEAN_SHARED = 4'b1000;
  localparam logic [3:0] ACSNOOP_CLEAN_INVALID = 4'b1001;
  localparam logic [3:0] ACSNOOP_MAKE_INVALID = 4'b1101;

  localparam logic [1:0] DOMAIN_NON_SHAREABLE = 2'b00;
  localparam logic [1:0] DOMAIN_INNER_SHAREABLE = 2'b01;

  localparam int unsigned RRESP_PASS_DIRTY = 2;
  localparam int unsigned CRRESP_DATA_TRANSFER = 0;
  localparam int unsigned CRRESP_ERROR = 1;
  localparam int unsigned CRRESP_PASS_DIRTY = 2;
  localparam int unsigned CRRESP_IS_SHARED = 3;
  localparam int unsigned CRRESP_WAS_UNIQUE = 4;

  // CONFIGURATION
  typedef struct packed {
    logic [PAGE_W-1:0]    base;       // first 4 KB page
    logic [PAGE_W-1:0]    limit;      // last 4 KB page, inclusive
    logic                 enable;
    logic                 coherent;
    logic                 strict;
    logic [NUM_PORTS-1:0] port_mask;
  } window_t;

  typedef window_t [NUM_WINDOWS-1:0] window_table_t;

  typedef struct packed {
    logic [LIMIT_W-1:0] own_limit;    // outstanding ReadUnique and MakeUnique
    logic [LIMIT_W-1:0] read_limit;   // outstanding ReadOnce and ReadNoSnoop
    logic [LIMIT_W-1:0] write_limit;  // outstanding WriteBack, Evict and WriteNoSnoop
  } ace_limits_t;

  typedef struct packed {
    logic [15:0]         idle_cycles;  // 0 keeps partial lines until another reason
    logic [LINE_IDX_W:0] low_water;    // free-line count below which partial lines close
  } evict_cfg_t;

  // ERROR LOG
  localparam int unsigned ERR_INC_W = 2;  // events one unit reports in a cycle, up to 3

  typedef logic [ERR_INC_W-1:0] err_count_t;

  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_DECODE        = 4'd1,
    ERR_BURST         = 4'd2,
    ERR_PORT_DISABLED = 4'd3,
    ERR_WLAST         = 4'd4,
    ERR_OWN_RESP      = 4'd5,
    ERR_WRITE_RESP    = 4'd6,
    ERR_READ_RESP     = 4'd7,
    ERR_RLAST         = 4'd8,
    ERR_UNKNOWN_ID    = 4'd9,
    ERR_SNOOP_TYPE    = 4'd10,
    ERR_OVERLAP       = 4'd11,
    ERR_DRAIN_TIMEOUT = 4'd12,
    ERR_STREAM_DROP   = 4'd13,
    ERR_FATAL_STATE   = 4'd15
  } err_code_e;

  typedef struct packed {
    logic                  valid;
    err_code_e             code;
    logic [PORT_IDX_W-1:0] port;
    logic [AXI_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
  } err_event_t;

  // WRITE PIECES
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic                   strict;
    logic                   coherent;
    logic [WIN_IDX_W-1:0]   window;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [LINE_OFS_W-1:0]  byte_lo;    // first byte of the span in the line
    logic [LINE_OFS_W-1:0]  byte_hi;    // last byte of the span, inclusive
    logic                   last;       // last piece of its burst
    logic [BQ_IDX_W-1:0]    bq;         // B entry of its burst
  } piece_t;

  typedef struct packed {
    logic [TRK_IDX_W-1:0]  trk;
    logic [LINE_IDX_W-1:0] line;
  } place_t;

  typedef struct packed {
    logic [PORT_IDX_W-1:0] port;
    logic [TRK_IDX_W-1:0]  trk;
    logic [LINE_IDX_W-1:0] line;
    piece_t                piece;
  } trk_alloc_t;

  typedef struct packed {
    logic [TRK_IDX_W-1:0]      trk;
    logic [LINE_IDX_W-1:0]     line;
    logic [NUM_LINES-1:0]      line_onehot;  // the same line as one bit, for the per-line selects
    logic [WORD_IDX_W-1:0]     word;
    logic [WORDS_PER_LINE-1:0] word_onehot;  // the same word as one bit, for the lane selects
    logic [ACE_STRB_W-1:0]     strb;
    logic [ACE_DATA_W-1:0]     data;
    logic                      piece_end;    // last word of the piece
    logic                      burst_err;    // WLAST mismatch, only on the last word of a burst
  } dev_word_t;

  typedef struct packed {
    logic [TRK_IDX_W-1:0]  trk;
    logic [LINE_IDX_W-1:0] line;
    logic [LINE_OFS_W-1:0] byte_lo;
    logic [LINE_OFS_W-1:0] byte_hi;
    logic                  drop;
  } retire_t;

  // A retired piece as the B queue of its port sees it
  typedef struct packed {
    logic [BQ_IDX_W-1:0] bq;
    logic                err;  // dropped, or WLAST error on its burst
  } piece_retire_t;

  // READS FROM DEVICE PORTS
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
    axi_burst_e          burst;
    logic                coherent;
    axi_resp_e           err;       // OKAY, or the error answered without a bus read
  } rd_req_t;

  typedef struct packed {
    logic [RD_SLOT_W-1:0] slot;
    logic [ADDR_W-1:0]    addr;
    logic [7:0]           len;
    logic [2:0]           size;
    axi_burst_e           burst;
    logic                 coherent;  // ReadOnce, else ReadNoSnoop
  } rd_ar_t;

  typedef struct packed {
    logic [RD_SLOT_W-1:0]  slot;
    logic [ACE_DATA_W-1:0] data;
    axi_resp_e             resp;
    logic                  last;  // last beat by the slot's ARLEN count
  } rd_beat_t;

  // A line address that a read waits on
  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line_addr;
  } rd_line_t;

  // LINE-LEVEL ACE REQUESTS
  typedef enum logic {
    OWN_READ_UNIQUE = 1'b0,
    OWN_MAKE_UNIQUE = 1'b1
  } own_op_e;

  typedef struct packed {
    logic [LINE_IDX_W-1:0]  line;
    logic [LINE_ADDR_W-1:0] line_addr;
    own_op_e                op;
  } own_req_t;

  typedef enum logic [1:0] {
    WR_WRITE_BACK     = 2'd0,
    WR_EVICT          = 2'd1,
    WR_WRITE_NO_SNOOP = 2'd2
  } wr_op_e;

  typedef struct packed {
    logic [LINE_IDX_W-1:0]  line;
    logic [LINE_ADDR_W-1:0] line_addr;
    wr_op_e                 op;
    logic [LINE_BYTES-1:0]  strb;
  } wr_req_t;

  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    logic [NUM_LINES-1:0]  line_onehot;  // the same line as one bit, for the per-line selects
    logic [WORD_IDX_W-1:0] word;
    logic [ACE_DATA_W-1:0] data;
    logic                  has_data;     // low for the single MakeUnique response beat
    logic                  last;
    logic [NUM_LINES-1:0]  err_onehot;   // the line's bit again when the beat carries an error
    logic                  pass_dirty;
  } fill_t;

  typedef struct packed {
    logic [NUM_LINES-1:0] line_onehot;  // the line as one bit per line
    logic [NUM_LINES-1:0] err_onehot;   // the line's bit again for an error response
  } wr_resp_t;

  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    logic [NUM_LINES-1:0]  line_onehot;  // the same line as one bit, for the slot select
    logic [WORD_IDX_W-1:0] word;
    logic                  pending;      // read the pending image instead of the visible one
  } ram_rd_t;

  // SNOOPS
  typedef struct packed {
    logic [NUM_LINES-1:0] line_onehot;  // the line as one bit per line
    logic                 invalidate;   // the snoop takes the line away
  } snp_take_t;

  typedef logic [NUM_LINES-1:0][LINE_ADDR_W-1:0] line_addr_vec_t;

  // RAM ADDRESS OF A LINE WORD
  function automatic logic [RAM_ADDR_W-1:0] ram_addr(input logic [LINE_IDX_W-1:0] line,
                                                     input logic [WORD_IDX_W-1:0] word);
    return {line, word};
  endfunction

  // LINE ID CHECK
  // An ACE ID names a line only in class 0 and with its bits above the line
  // index clear. Fewer lines than the ID index holds would otherwise let an
  // unknown ID alias onto a line.
  function automatic logic is_line_id(input logic [ACE_ID_W-1:0] id);
    return !id[ACE_ID_W-1] && (ACE_IDX_W'(id[LINE_IDX_W-1:0]) == id[ACE_IDX_W-1:0]);
  endfunction

  // BYTE MASK OF A SPAN
  function automatic logic [LINE_BYTES-1:0] span_mask(input logic [LINE_OFS_W-1:0] byte_lo,
                                                      input logic [LINE_OFS_W-1:0] byte_hi);
    logic [LINE_BYTES-1:0] upto_hi;
    logic [LINE_BYTES-1:0] below_lo;
    upto_hi  = {LINE_BYTES{1'b1}} >> (LINE_BYTES - 1 - int'(byte_hi));
    below_lo = ~({LINE_BYTES{1'b1}} << byte_lo);
    return upto_hi & ~below_lo;
  endfunction

  // verilator lint_on UNUSEDPARAM

endpackage
