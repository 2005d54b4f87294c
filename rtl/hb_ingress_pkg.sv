// Types and sizes local to the device ingress.
package hb_ingress_pkg;

  import hb_pkg::*;

  // SIZES
  localparam int unsigned BURST_FIFO_DEPTH = 4;
  localparam int unsigned PLACE_FIFO_DEPTH = 16;
  localparam int unsigned WRAP_MASK_W = 7;  // largest wrap region is 16 beats of 8 bytes
  localparam int unsigned BEATS_W = 9;  // 1 to 256 beats of a burst
  localparam int unsigned PIECE_BEATS_W = 7;  // 1 to 64 beats of a piece
  localparam int unsigned BURST_PIECES_W = 7;  // 1 to 33 line pieces of a burst
  localparam int unsigned PEND_W = 8;
  localparam int unsigned OWED_CNT_W = 10;  // signed, W beats ahead of their AW count below zero
  localparam int unsigned BQ_CNT_W = $clog2(BQ_DEPTH + 1);
  localparam int unsigned NC_CNT_W = $clog2(NC_BURSTS_MAX + 1);
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);

  // ADDRESS REQUEST AS RECEIVED
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
    axi_burst_e          burst;
  } ax_req_t;

  // DECODE RESULT
  typedef struct packed {
    axi_resp_e                 resp;
    err_code_e                 code;
    logic [WIN_IDX_W-1:0]      window;
    logic                      coherent;
    logic                      strict;
    logic [ADDR_W-1:0]         start_addr;  // aligned to the size for WRAP
    logic                      wrap;
    logic [WRAP_MASK_W-1:0]    wrap_mask;
    logic [BURST_PIECES_W-1:0] pieces;      // line pieces the burst is cut into
  } ax_dec_t;

  // ACCEPTED WRITE BURST
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [ADDR_W-1:0]      addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic                   wrap;
    logic [WRAP_MASK_W-1:0] wrap_mask;
    axi_resp_e              resp;       // OKAY, or the error answered without a piece
    logic                   strict;
    logic                   coherent;
    logic [WIN_IDX_W-1:0]   window;
    logic [BQ_IDX_W-1:0]    bq;         // B entry reserved at acceptance
  } burst_t;

  // DECODED BURST AS ITS B ENTRY SEES IT
  typedef struct packed {
    logic [BQ_IDX_W-1:0]       bq;
    axi_resp_e                 resp;
    logic                      coherent;
    logic [BURST_PIECES_W-1:0] pieces;
  } bq_decode_t;

  // B ENTRY
  typedef struct packed {
    logic [AXI_ID_W-1:0]       id;
    axi_resp_e                 resp;        // decode result
    logic                      err;         // a piece dropped, or WLAST error
    logic                      coherent;
    logic                      decoded;
    logic                      beats_done;  // every W beat of an error burst taken
    logic [BURST_PIECES_W-1:0] live;        // pieces not yet committed or dropped
  } bq_entry_t;

  // W BEAT AS RECEIVED
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  // W CONSUMER STATES
  typedef enum logic [1:0] {
    WC_IDLE    = 2'd0,
    WC_DATA    = 2'd1,
    WC_DISCARD = 2'd2
  } wc_state_e;

  // SIZE MASK OF A BEAT
  function automatic logic [ADDR_W-1:0] size_mask(input logic [1:0] size);
    return ~({ADDR_W{1'b1}} << size);
  endfunction

  // NEXT BEAT OR PIECE ADDRESS
  // INCR bursts use an all-ones wrap mask, so the same expression serves both types.
  function automatic logic [ADDR_W-1:0] step_addr(input logic [ADDR_W-1:0] aligned,
                                                  input logic [ADDR_W-1:0] wrap_mask,
                                                  input logic [ADDR_W-1:0] bytes);
    return (aligned & ~wrap_mask) | ((aligned + bytes) & wrap_mask);
  endfunction

endpackage
