// Line piece generator and piece offer of one port.
module hb_ingress_piece
  import hb_pkg::*;
  import hb_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BURST QUEUE
    input  logic   aw_pg_valid_s0,
    input  burst_t aw_pg_burst_s0,
    output logic   pg_aw_pop_s0,

    // PIECE OFFER
    output logic   ing_lb_piece_valid_q,
    output piece_t ing_lb_piece_q,
    input  logic   lb_ing_piece_ready_s0,

    // W CONSUMER
    input logic wc_pg_beat_done_s0,

    // STATUS
    output logic pg_port_busy_s0
);

  // GENERATOR STATE
  logic                       gen_run_q;
  // verilator lint_off UNUSEDSIGNAL
  burst_t                     gen_burst_q;  // address and length are in counters, resp is OKAY
  // verilator lint_on UNUSEDSIGNAL
  logic   [       ADDR_W-1:0] gen_addr_q;
  logic   [      BEATS_W-1:0] gen_left_q;

  // PIECE ARITHMETIC
  logic   [       ADDR_W-1:0] size_bytes_mask_s0;
  logic   [       ADDR_W-1:0] aligned_addr_s0;
  logic   [       ADDR_W-1:0] step_mask_s0;
  logic   [   LINE_OFS_W-1:0] aligned_ofs_s0;
  logic   [   LINE_OFS_W-1:0] wrap_ofs_mask_s0;
  logic                       small_wrap_s0;
  logic   [     LINE_OFS_W:0] room_bytes_s0;
  logic   [PIECE_BEATS_W-1:0] room_beats_s0;
  logic   [PIECE_BEATS_W-1:0] run_beats_s0;
  logic   [     LINE_OFS_W:0] run_bytes_s0;
  logic                       run_last_s0;
  piece_t                     gen_piece_s0;
  logic   [PIECE_BEATS_W-1:0] gen_beats_s0;
  logic   [       ADDR_W-1:0] gen_next_addr_s0;

  // OFFER STATE
  logic                       piece_full_q;
  logic   [PIECE_BEATS_W-1:0] piece_beats_q;
  logic                       piece_take_s0;
  logic                       gen_emit_s0;
  logic                       gen_load_s0;
  logic   [       PEND_W-1:0] pend_q;
  logic   [       PEND_W-1:0] pend_d;
  logic                       pend_en_s0;

  function automatic logic cap_ok(input logic [PEND_W-1:0] pend,
                                  input logic [PIECE_BEATS_W-1:0] beats);
    return (pend == '0)
        || ((PEND_W + 1)'(pend) + (PEND_W + 1)'(beats) <= (PEND_W + 1)'(AHEAD_BEATS_MAX));
  endfunction

  // PIECE OF THE CURRENT ADDRESS
  // A wrap region of up to one line stays in one line, so it forms a single piece covering
  // the whole region. The 128-byte region splits at line ends like INCR and wraps on the
  // upper line end.
  assign size_bytes_mask_s0 = size_mask(gen_burst_q.size[1:0]);
  assign aligned_addr_s0 = gen_addr_q & ~size_bytes_mask_s0;
  assign aligned_ofs_s0 = aligned_addr_s0[LINE_OFS_W-1:0];
  assign wrap_ofs_mask_s0 = gen_burst_q.wrap_mask[LINE_OFS_W-1:0];
  assign small_wrap_s0 = gen_burst_q.wrap && !gen_burst_q.wrap_mask[LINE_OFS_W];
  assign step_mask_s0 = gen_burst_q.wrap ? ADDR_W'(gen_burst_q.wrap_mask) : '1;
  assign room_bytes_s0 = (LINE_OFS_W + 1)'(LINE_BYTES) - {1'b0, aligned_ofs_s0};
  assign room_beats_s0 = room_bytes_s0 >> gen_burst_q.size[1:0];
  assign run_beats_s0 = (gen_left_q < BEATS_W'(room_beats_s0)) ? PIECE_BEATS_W'(gen_left_q)
      : room_beats_s0;
  assign run_bytes_s0 = run_beats_s0 << gen_burst_q.size[1:0];
  assign run_last_s0 = (BEATS_W'(run_beats_s0) == gen_left_q);
  assign gen_next_addr_s0 = step_addr(aligned_addr_s0, step_mask_s0, ADDR_W'(run_bytes_s0));

  always_comb begin
    gen_piece_s0.id        = gen_burst_q.id;
    gen_piece_s0.strict    = gen_burst_q.strict;
    gen_piece_s0.coherent  = gen_burst_q.coherent;
    gen_piece_s0.window    = gen_burst_q.window;
    gen_piece_s0.bq        = gen_burst_q.bq;
    gen_piece_s0.line_addr = aligned_addr_s0[ADDR_W-1:LINE_OFS_W];
    if (small_wrap_s0) begin
      gen_piece_s0.byte_lo = aligned_ofs_s0 & ~wrap_ofs_mask_s0;
      gen_piece_s0.byte_hi = aligned_ofs_s0 | wrap_ofs_mask_s0;
      gen_piece_s0.last    = 1'b1;
      gen_beats_s0         = PIECE_BEATS_W'(gen_left_q);
    end else begin
      gen_piece_s0.byte_lo = gen_addr_q[LINE_OFS_W-1:0];
      gen_piece_s0.byte_hi = LINE_OFS_W'({1'b0, aligned_ofs_s0} + run_bytes_s0 - 1'b1);
      gen_piece_s0.last    = run_last_s0;
      gen_beats_s0         = run_beats_s0;
    end
  end

  // GENERATOR
  assign piece_take_s0 = ing_lb_piece_valid_q && lb_ing_piece_ready_s0;
  assign gen_emit_s0   = gen_run_q && (!piece_full_q || piece_take_s0);
  assign gen_load_s0   = (!gen_run_q || (gen_emit_s0 && gen_piece_s0.last)) && aw_pg_valid_s0;
  assign pg_aw_pop_s0  = gen_load_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_run_q   <= 1'b0;
      gen_burst_q <= '0;
      gen_addr_q  <= '0;
      gen_left_q  <= '0;
    end else begin
      if (gen_load_s0) begin
        gen_run_q   <= 1'b1;
        gen_burst_q <= aw_pg_burst_s0;
        gen_addr_q  <= aw_pg_burst_s0.addr;
        gen_left_q  <= BEATS_W'(aw_pg_burst_s0.len) + BEATS_W'(1);
      end else if (gen_emit_s0) begin
        gen_run_q  <= !gen_piece_s0.last;
        gen_addr_q <= gen_next_addr_s0;
        gen_left_q <= gen_left_q - BEATS_W'(gen_beats_s0);
      end
    end
  end

  // PLACED BEATS WAITING FOR DATA
  assign pend_d = pend_q + (piece_take_s0 ? PEND_W'(piece_beats_q) : '0)
      - PEND_W'(wc_pg_beat_done_s0);

  assign pend_en_s0 = piece_take_s0 || wc_pg_beat_done_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else if (pend_en_s0) begin
      pend_q <= pend_d;
    end
  end

  // OFFER
  // A loaded piece is offered once the placed beats still waiting for data leave room.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_full_q         <= 1'b0;
      ing_lb_piece_valid_q <= 1'b0;
      ing_lb_piece_q       <= '0;
      piece_beats_q        <= '0;
    end else begin
      if (gen_emit_s0) begin
        piece_full_q         <= 1'b1;
        ing_lb_piece_valid_q <= cap_ok(pend_d, gen_beats_s0);
        ing_lb_piece_q       <= gen_piece_s0;
        piece_beats_q        <= gen_beats_s0;
      end else if (piece_take_s0) begin
        piece_full_q         <= 1'b0;
        ing_lb_piece_valid_q <= 1'b0;
      end else if (piece_full_q && !ing_lb_piece_valid_q) begin
        ing_lb_piece_valid_q <= cap_ok(pend_d, piece_beats_q);
      end
    end
  end

  assign pg_port_busy_s0 = gen_run_q || piece_full_q;

endmodule
