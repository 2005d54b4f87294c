// Line piece generator for the read bursts of one port.
module hb_rdp_split
  import hb_pkg::*;
  import hb_rdp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DECODED BURST FROM INGRESS
    input  logic    ing_rdp_req_valid_q,
    input  rd_req_t ing_rdp_req_q,
    output logic    rdp_ing_req_ready_s0,

    // CURRENT PIECE
    output logic       split_piece_valid_s0,
    output rdp_piece_t split_piece_s0,
    input  logic       split_piece_take_s0
);

  localparam int unsigned SPAN_W = LINE_OFS_W + 4;

  // PROGRESS THROUGH THE BURST
  logic                  more_q;  // an earlier piece of the burst has been taken
  logic [    ADDR_W-1:0] addr_q;
  logic [  REMAIN_W-1:0] remain_q;

  logic [    ADDR_W-1:0] addr_s0;
  logic [  REMAIN_W-1:0] remain_s0;
  logic                  wrap_s0;
  logic                  wrap_small_s0;
  logic [    SPAN_W-1:0] wrap_bytes_s0;
  logic [LINE_OFS_W-1:0] wrap_mask_s0;
  logic [LINE_OFS_W-1:0] ofs_s0;
  logic [LINE_OFS_W-1:0] aligned_s0;
  logic [  REMAIN_W-1:0] room_s0;
  logic [  REMAIN_W-1:0] beats_s0;
  logic                  last_s0;
  logic [    ADDR_W-1:0] next_addr_s0;

  assign addr_s0 = more_q ? addr_q : ing_rdp_req_q.addr;
  assign remain_s0 = more_q ? remain_q : REMAIN_W'(ing_rdp_req_q.len) + 1'b1;

  // WRAP CONTAINER
  // A device WRAP burst is at most 16 beats of 8 bytes, so its container is
  // at most two lines.
  assign wrap_s0 = (ing_rdp_req_q.burst == BURST_WRAP);
  assign wrap_bytes_s0 = (SPAN_W'(ing_rdp_req_q.len) + 1'b1) << ing_rdp_req_q.size;
  assign wrap_small_s0 = wrap_s0 && (wrap_bytes_s0 <= SPAN_W'(LINE_BYTES));
  assign wrap_mask_s0 = wrap_small_s0 ? LINE_OFS_W'(wrap_bytes_s0 - 1'b1) : '1;

  // BEATS IN THIS LINE
  assign ofs_s0 = addr_s0[LINE_OFS_W-1:0];
  assign aligned_s0 = ofs_s0 & ~(LINE_OFS_W'((1 << ing_rdp_req_q.size) - 1));
  assign room_s0 = REMAIN_W'((SPAN_W'(LINE_BYTES) - SPAN_W'(aligned_s0)) >> ing_rdp_req_q.size);
  assign beats_s0 = (wrap_small_s0 || (remain_s0 <= room_s0)) ? remain_s0 : room_s0;
  assign last_s0 = (beats_s0 == remain_s0);

  always_comb begin
    split_piece_s0           = '0;
    split_piece_s0.id        = ing_rdp_req_q.id;
    split_piece_s0.err       = (ing_rdp_req_q.err != RESP_OKAY);
    split_piece_s0.err_resp  = ing_rdp_req_q.err;
    split_piece_s0.coherent  = ing_rdp_req_q.coherent;
    split_piece_s0.last      = last_s0;
    split_piece_s0.line_addr = addr_s0[ADDR_W-1:LINE_OFS_W];
    split_piece_s0.first_ofs = ofs_s0;
    split_piece_s0.size      = ing_rdp_req_q.size;
    split_piece_s0.wrap_mask = wrap_mask_s0;
    split_piece_s0.beats_m1  = BEAT_CNT_W'(beats_s0 - 1'b1);
    split_piece_s0.ace_burst = wrap_small_s0 ? BURST_WRAP : BURST_INCR;

    // An error burst is one entry of ARLEN+1 beats.
    if (split_piece_s0.err) begin
      split_piece_s0.last     = 1'b1;
      split_piece_s0.beats_m1 = ing_rdp_req_q.len;
    end
  end

  assign split_piece_valid_s0 = ing_rdp_req_valid_q;
  assign rdp_ing_req_ready_s0 = split_piece_take_s0 && split_piece_s0.last;

  // NEXT PIECE ADDRESS
  // The next piece starts on a line boundary, inside the wrap container.
  always_comb begin
    next_addr_s0 = {addr_s0[ADDR_W-1:LINE_OFS_W] + 1'b1, LINE_OFS_W'(0)};
    if (wrap_s0) begin
      next_addr_s0 = {addr_s0[ADDR_W-1:LINE_OFS_W+1], !addr_s0[LINE_OFS_W], LINE_OFS_W'(0)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q   <= 1'b0;
      addr_q   <= '0;
      remain_q <= '0;
    end else if (split_piece_take_s0) begin
      more_q   <= !split_piece_s0.last;
      addr_q   <= next_addr_s0;
      remain_q <= remain_s0 - beats_s0;
    end
  end

endmodule
