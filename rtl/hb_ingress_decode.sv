// Window decode and burst legality check of one AW or AR request.
module hb_ingress_decode
  import hb_pkg::*;
  import hb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    // verilator lint_off UNUSEDSIGNAL
    input  ax_req_t       req_s0,         // the ID is not decoded
    // verilator lint_on UNUSEDSIGNAL
    input  window_table_t windows_q,
    input  logic          port_enable_q,
    output ax_dec_t       dec_s0
);

  localparam int unsigned TOTAL_W = 12;  // 256 beats of 8 bytes

  logic [        ADDR_W-1:0] size_bytes_mask_s0;
  logic [        ADDR_W-1:0] aligned_addr_s0;
  logic                      wrap_s0;
  logic                      wrap_len_ok_s0;
  logic                      burst_bad_s0;
  logic [   WRAP_MASK_W-1:0] wrap_mask_s0;
  logic [       TOTAL_W-1:0] total_bytes_s0;
  logic [          ADDR_W:0] incr_last_s0;
  logic [          ADDR_W:0] wrap_last_s0;
  logic [          ADDR_W:0] last_byte_s0;
  logic [        PAGE_W-1:0] first_page_s0;
  logic [        PAGE_W-1:0] last_page_s0;
  logic [   NUM_WINDOWS-1:0] match_s0;
  logic                      hit_s0;
  logic                      hit_end_ok_s0;
  logic [     WIN_IDX_W-1:0] hit_idx_s0;
  logic [BURST_PIECES_W-1:0] pieces_s0;

  // LEGALITY
  assign wrap_s0 = (req_s0.burst == BURST_WRAP);
  assign wrap_len_ok_s0 = (req_s0.len == 8'd1) || (req_s0.len == 8'd3) || (req_s0.len == 8'd7) ||
      (req_s0.len == 8'd15);
  assign burst_bad_s0 = (req_s0.burst == BURST_FIXED) || (req_s0.burst == BURST_RSVD) ||
      (req_s0.size > 3'd3) || (wrap_s0 && !wrap_len_ok_s0) ||
      (wrap_s0 && ((req_s0.addr & size_bytes_mask_s0) != '0));

  // BURST EXTENT
  assign size_bytes_mask_s0 = size_mask(req_s0.size[1:0]);
  assign aligned_addr_s0 = req_s0.addr & ~size_bytes_mask_s0;
  assign wrap_mask_s0 = {req_s0.len[3:0], 3'b111} >> (2'd3 - req_s0.size[1:0]);
  assign total_bytes_s0 = ({4'd0, req_s0.len} + 12'd1) << req_s0.size[1:0];
  assign incr_last_s0 = {1'b0, aligned_addr_s0} + (ADDR_W + 1)'(total_bytes_s0) - 1'b1;
  assign wrap_last_s0 = {1'b0, aligned_addr_s0 | ADDR_W'(wrap_mask_s0)};
  assign last_byte_s0 = wrap_s0 ? wrap_last_s0 : incr_last_s0;
  assign first_page_s0 = req_s0.addr[ADDR_W-1-:PAGE_W];
  assign last_page_s0 = last_byte_s0[ADDR_W-1-:PAGE_W];

  // LINE PIECES
  // A wrap region of one line or less is one piece. A 128-byte region is two
  // pieces from a line start and three from anywhere else, because the
  // first line is entered again after the wrap.
  always_comb begin
    if (!wrap_s0) begin
      pieces_s0 = BURST_PIECES_W'(incr_last_s0[ADDR_W:LINE_OFS_W] -
                               {1'b0, aligned_addr_s0[ADDR_W-1:LINE_OFS_W]}) + 1'b1;
    end else if (!wrap_mask_s0[LINE_OFS_W]) begin
      pieces_s0 = BURST_PIECES_W'(1);
    end else if (aligned_addr_s0[LINE_OFS_W-1:0] == '0) begin
      pieces_s0 = BURST_PIECES_W'(2);
    end else begin
      pieces_s0 = BURST_PIECES_W'(3);
    end
  end

  // WINDOW MATCH
  always_comb begin
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      match_s0[i] = windows_q[i].enable && windows_q[i].port_mask[PORT] &&
          (first_page_s0 >= windows_q[i].base) && (first_page_s0 <= windows_q[i].limit);
    end
  end

  // Enabled windows never overlap, so the first match is the only one.
  always_comb begin
    hit_s0        = 1'b0;
    hit_idx_s0    = '0;
    hit_end_ok_s0 = 1'b0;
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      if (match_s0[i] && !hit_s0) begin
        hit_s0        = 1'b1;
        hit_idx_s0    = WIN_IDX_W'(i);
        hit_end_ok_s0 = !last_byte_s0[ADDR_W] && (last_page_s0 <= windows_q[i].limit);
      end
    end
  end

  // RESULT
  always_comb begin
    dec_s0.resp       = RESP_OKAY;
    dec_s0.code       = ERR_NONE;
    dec_s0.window     = hit_idx_s0;
    dec_s0.coherent   = windows_q[hit_idx_s0].coherent;
    dec_s0.strict     = windows_q[hit_idx_s0].strict;
    dec_s0.start_addr = wrap_s0 ? aligned_addr_s0 : req_s0.addr;
    dec_s0.wrap       = wrap_s0;
    dec_s0.wrap_mask  = wrap_mask_s0;
    dec_s0.pieces     = pieces_s0;
    if (!port_enable_q) begin
      dec_s0.resp = RESP_SLVERR;
      dec_s0.code = ERR_PORT_DISABLED;
    end else if (burst_bad_s0) begin
      dec_s0.resp = RESP_SLVERR;
      dec_s0.code = ERR_BURST;
    end else if (!hit_s0 || !hit_end_ok_s0) begin
      dec_s0.resp = RESP_DECERR;
      dec_s0.code = ERR_DECODE;
    end
  end

endmodule
