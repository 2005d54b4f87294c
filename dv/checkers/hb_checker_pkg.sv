// Burst decode and piece count of device writes, computed from the AW alone.
package hb_checker_pkg;
  import hb_pkg::*;

  localparam int unsigned PIECE_COUNT_W = 6;  // an INCR burst of 256 beats touches up to 33 lines

  typedef enum logic [1:0] {
    CLASS_GOOD   = 2'd0,  // pieces, then OKAY or SLVERR
    CLASS_DECERR = 2'd1,
    CLASS_SLVERR = 2'd2
  } class_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [WIN_IDX_W-1:0] window;
    logic                 coherent;
    logic                 strict;
  } burst_view_t;

  // INDEPENDENT DECODE
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic class_e classify(input window_table_t windows, input logic enable,
                                      input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst,
                                      input int unsigned port, output burst_view_t view);
    logic            hit;
    logic [ADDR_W:0] last_byte;  // one bit wider to catch a wrap past the top
    hit  = 1'b0;
    view = '0;
    if (burst == BURST_WRAP) begin
      last_byte = {1'b0, addr};  // a wrap region never leaves its 4 KB page
    end else begin
      last_byte = {1'b0, addr & ~((ADDR_W'(1) << size) - 1'b1)}
                + ((33'(len) + 33'd1) << size) - 33'd1;
    end
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      if (windows[i].enable && windows[i].port_mask[port]
          && (addr[ADDR_W-1-:PAGE_W] >= windows[i].base)
          && (addr[ADDR_W-1-:PAGE_W] <= windows[i].limit)
          && !last_byte[ADDR_W] && (last_byte[ADDR_W-1-:PAGE_W] <= windows[i].limit)) begin
        hit           = 1'b1;
        view.window   = WIN_IDX_W'(i);
        view.coherent = windows[i].coherent;
        view.strict   = windows[i].strict;
      end
    end
    if (!enable || !((burst == BURST_INCR) || (burst == BURST_WRAP)) || (size > 3'd3)) begin
      return CLASS_SLVERR;
    end
    if ((burst == BURST_WRAP) && (!(len inside {8'd1, 8'd3, 8'd7, 8'd15})
        || ((addr[2:0] & ~(3'b111 << size)) != '0))) begin
      return CLASS_SLVERR;
    end
    return hit ? CLASS_GOOD : CLASS_DECERR;
  endfunction

  // LINE PIECES OF A LEGAL BURST
  // A wrap container of 128 bytes is the only one that spans two lines. Started
  // off a line boundary it is walked as a run in one line, the whole other line,
  // and the rest of the first line, which makes three pieces.
  function automatic logic [PIECE_COUNT_W-1:0] piece_count(
      input logic [ADDR_W-1:0] addr, input logic [7:0] len, input logic [2:0] size,
      input logic [1:0] burst);
    logic [ADDR_W:0] first_byte;
    logic [ADDR_W:0] last_byte;
    logic [ADDR_W:0] lines;
    if (burst == BURST_WRAP) begin
      if (((33'(len) + 33'd1) << size) <= 33'(LINE_BYTES)) return PIECE_COUNT_W'(1);
      return (addr[LINE_OFS_W-1:0] == '0) ? PIECE_COUNT_W'(2) : PIECE_COUNT_W'(3);
    end
    first_byte = {1'b0, addr & ~((ADDR_W'(1) << size) - 1'b1)};
    last_byte  = first_byte + ((33'(len) + 33'd1) << size) - 33'd1;
    lines      = (last_byte >> LINE_OFS_W) - (first_byte >> LINE_OFS_W) + 33'd1;
    return PIECE_COUNT_W'(lines);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
