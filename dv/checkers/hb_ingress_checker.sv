// Handshake, owed beat and queue checks for one ingress port.
module hb_ingress_checker
  import hb_pkg::*;
  import hb_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DEVICE PORT
    input logic                dev_awvalid,
    input logic                dev_awready,
    input logic [         7:0] dev_awlen,
    input logic                dev_bvalid,
    input logic                dev_bready,
    input logic [AXI_ID_W-1:0] dev_bid,
    input logic [         1:0] dev_bresp,

    // UNIT OUTPUTS
    input logic          ing_lb_piece_valid_q,
    input piece_t        ing_lb_piece_q,
    input logic          lb_ing_piece_ready_s0,
    input logic          ing_lb_word_valid_q,
    input dev_word_t     ing_lb_word_q,
    input logic          lb_ing_word_ready_s0,
    input logic          ing_rdp_req_valid_q,
    input rd_req_t       ing_rdp_req_q,
    input logic          rdp_ing_req_ready_s0,
    input logic          ing_reg_port_idle_s0,
    input logic          trk_ing_retire_valid_s0,
    // verilator lint_off UNUSEDSIGNAL
    input piece_retire_t trk_ing_retire_s0,        // entry index only
    // verilator lint_on UNUSEDSIGNAL

    // INTERNAL STATE
    input logic signed [   OWED_CNT_W-1:0] owed_q,
    input logic        [       PEND_W-1:0] pend_q,
    input logic        [PIECE_BEATS_W-1:0] piece_beats_q,
    input logic        [              4:0] place_count_q,
    input logic                            place_push,
    input logic        [     BQ_CNT_W-1:0] bq_count_q,
    // verilator lint_off UNUSEDSIGNAL
    input bq_entry_t   [     BQ_DEPTH-1:0] bq_entry_q,           // counts and flags only
    // verilator lint_on UNUSEDSIGNAL
    input logic                            wc_bq_done_valid_s0,
    input logic        [     BQ_IDX_W-1:0] wc_bq_done_idx_s0,
    input logic        [   WBUF_CNT_W-1:0] wbuf_count_q,
    input logic        [     NC_CNT_W-1:0] nc_count_q,
    input logic                            burst_push_s0,
    input logic                            burst_coherent_s0,

    // ERROR EVENTS
    input logic       wc_err_valid_s0,
    input logic       aw_err_valid_s0,
    input logic       ar_err_valid_s0,
    // verilator lint_off UNUSEDSIGNAL
    input err_event_t ing_reg_err_q,       // valid only
    // verilator lint_on UNUSEDSIGNAL
    input err_count_t ing_reg_err_count_q
);

  localparam int OWED_LIMIT = OWED_BEATS_MAX;
  localparam int AHEAD_LIMIT = AHEAD_BEATS_MAX;
  localparam int OWED_MIN = -16;  // W buffer full ahead of any AW
  localparam int OWED_MAX = 256;  // longest burst accepted with nothing owed
  localparam int PLACE_MAX = PLACE_FIFO_DEPTH;
  localparam int BQ_MAX = BQ_DEPTH;
  localparam int NC_LIMIT = NC_BURSTS_MAX;

  // HANDSHAKES
  piece_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_lb_piece_valid_q && !lb_ing_piece_ready_s0 |=>
      ing_lb_piece_valid_q && $stable(
      ing_lb_piece_q
  ));

  word_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_lb_word_valid_q && !lb_ing_word_ready_s0 |=>
      ing_lb_word_valid_q && $stable(
      ing_lb_word_q
  ));

  read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_rdp_req_valid_q && !rdp_ing_req_ready_s0 |=>
      ing_rdp_req_valid_q && $stable(
      ing_rdp_req_q
  ));

  b_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_bvalid && !dev_bready |=> dev_bvalid && $stable(
      dev_bid
  ) && $stable(
      dev_bresp
  ));

  // OWED BEATS
  owed_cap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_awvalid && dev_awready |->
      (owed_q <= 0) || (int'(owed_q) + int'(dev_awlen) + 1 <= OWED_LIMIT));

  owed_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(owed_q) >= OWED_MIN) && (int'(owed_q) <= OWED_MAX));

  // W beats ahead of their AW sit in the W buffer.
  ahead_in_buffer_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owed_q < 0) |-> (-int'(owed_q) <= int'(wbuf_count_q)));

  // PIECE CAP AND PLACEMENT QUEUE
  piece_cap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_lb_piece_valid_q |->
      (pend_q == '0) || (int'(pend_q) + int'(piece_beats_q) <= AHEAD_LIMIT));

  place_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_push |-> int'(place_count_q) < PLACE_MAX);

  place_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(place_count_q) <= int'(pend_q));

  // WORDS
  burst_err_on_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_lb_word_valid_q && ing_lb_word_q.burst_err |-> ing_lb_word_q.piece_end);

  // B ENTRIES
  // Every accepted AW finds a free B entry.
  b_entry_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_awvalid && dev_awready |-> int'(bq_count_q) < BQ_MAX);

  b_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(bq_count_q) <= BQ_MAX);

  // A retire names a decoded burst with a live piece, and the beats of an error burst end once.
  b_retire_live_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_ing_retire_valid_s0 |-> bq_entry_q[trk_ing_retire_s0.bq].decoded
      && (bq_entry_q[trk_ing_retire_s0.bq].live != '0));

  b_error_beats_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wc_bq_done_valid_s0 |-> bq_entry_q[wc_bq_done_idx_s0].decoded
      && !bq_entry_q[wc_bq_done_idx_s0].beats_done
      && (bq_entry_q[wc_bq_done_idx_s0].resp != RESP_OKAY));

  // NON-COHERENT ADMISSION
  // The limit is applied at AW acceptance, so decode never pushes a non-coherent burst past it.
  nc_push_below_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_push_s0 && !burst_coherent_s0 |-> int'(nc_count_q) < NC_LIMIT);

  // ERROR EVENTS
  err_count_t err_events_s0;

  assign err_events_s0 = ERR_INC_W'(wc_err_valid_s0) + ERR_INC_W'(aw_err_valid_s0) +
      ERR_INC_W'(ar_err_valid_s0);

  err_record_with_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_reg_err_q.valid == (ing_reg_err_count_q != '0));

  err_count_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) ing_reg_err_count_q == $past(err_events_s0));

  err_record_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) ing_reg_err_count_q > 1);

  // IDLE
  idle_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_reg_port_idle_s0 |-> (owed_q <= 0) && (pend_q == '0) && (place_count_q == '0) &&
      !ing_lb_piece_valid_q && !ing_lb_word_valid_q);

endmodule

bind hb_ingress_port hb_ingress_checker u_hb_ingress_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dev_awvalid            (dev_awvalid),
    .dev_awready            (dev_awready),
    .dev_awlen              (dev_awlen),
    .dev_bvalid             (dev_bvalid),
    .dev_bready             (dev_bready),
    .dev_bid                (dev_bid),
    .dev_bresp              (dev_bresp),
    .ing_lb_piece_valid_q   (ing_lb_piece_valid_q),
    .ing_lb_piece_q         (ing_lb_piece_q),
    .lb_ing_piece_ready_s0  (lb_ing_piece_ready_s0),
    .ing_lb_word_valid_q    (ing_lb_word_valid_q),
    .ing_lb_word_q          (ing_lb_word_q),
    .lb_ing_word_ready_s0   (lb_ing_word_ready_s0),
    .ing_rdp_req_valid_q    (ing_rdp_req_valid_q),
    .ing_rdp_req_q          (ing_rdp_req_q),
    .rdp_ing_req_ready_s0   (rdp_ing_req_ready_s0),
    .ing_reg_port_idle_s0   (ing_reg_port_idle_s0),
    .trk_ing_retire_valid_s0(trk_ing_retire_valid_s0),
    .trk_ing_retire_s0      (trk_ing_retire_s0),
    .owed_q                 (aw_owed_q),
    .pend_q                 (u_piece.pend_q),
    .piece_beats_q          (u_piece.piece_beats_q),
    .place_count_q          (pq_count_q),
    .place_push             (pq_push_s0),
    .bq_count_q             (u_bq.count_q),
    .bq_entry_q             (u_bq.entry_q),
    .wc_bq_done_valid_s0    (wc_bq_done_valid_s0),
    .wc_bq_done_idx_s0      (wc_bq_done_idx_s0),
    .wbuf_count_q           (u_wpath.wbuf_count_q),
    .nc_count_q             (u_aw.nc_count_q),
    .burst_push_s0          (aw_pg_push_s0),
    .burst_coherent_s0      (aw_all_burst_s0.coherent),
    .wc_err_valid_s0        (wc_err_s0.valid),
    .aw_err_valid_s0        (aw_err_s0.valid),
    .ar_err_valid_s0        (ar_err_s0.valid),
    .ing_reg_err_q          (ing_reg_err_q),
    .ing_reg_err_count_q    (ing_reg_err_count_q)
);
