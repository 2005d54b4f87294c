// W beat buffer, beat consumer and word staging of one port.
module hb_ingress_wpath
  import hb_pkg::*;
  import hb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // DEVICE W
    input  logic                  dev_wvalid,
    output logic                  dev_wready,
    input  logic [AXI_DATA_W-1:0] dev_wdata,
    input  logic [AXI_STRB_W-1:0] dev_wstrb,
    input  logic                  dev_wlast,

    // BURST QUEUE
    input  logic   aw_wc_valid_s0,
    input  burst_t aw_wc_burst_s0,
    output logic   wc_aw_pop_s0,

    // PLACEMENT QUEUE
    input  logic   pq_wc_valid_s0,
    input  place_t pq_wc_place_s0,
    output logic   wc_pq_pop_s0,

    // WORD OUTPUT
    output logic      ing_lb_word_valid_q,
    output dev_word_t ing_lb_word_q,
    input  logic      lb_ing_word_ready_s0,

    // ERROR BURST BEATS TAKEN
    output logic                wc_bq_done_valid_s0,
    output logic [BQ_IDX_W-1:0] wc_bq_done_idx_s0,

    // BEAT EVENTS
    output logic wc_aw_beat_in_s0,
    output logic wc_pg_beat_done_s0,

    // STATUS
    output logic       wc_port_busy_s0,
    output err_event_t wc_port_err_s0
);

  // W BUFFER
  wbeat_t                     wbuf_in_s0;
  wbeat_t                     wbuf_head_s0;
  logic                       wbuf_head_valid_s0;
  logic                       wbuf_push_s0;
  logic                       wbuf_pop_s0;
  logic      [WBUF_CNT_W-1:0] wbuf_count_q;
  // verilator lint_off UNUSEDSIGNAL
  logic                       wbuf_in_ready_s0;  // WREADY is built from the count
  // verilator lint_on UNUSEDSIGNAL
  logic                       wbuf_open_q;

  // CONSUMER STATE
  wc_state_e                  wc_state_q;
  // verilator lint_off UNUSEDSIGNAL
  burst_t                     wc_burst_q;  // length is counted below, attributes are not needed
  // verilator lint_on UNUSEDSIGNAL
  logic      [    ADDR_W-1:0] wc_addr_q;
  logic      [           7:0] wc_left_q;
  logic                       wc_wlast_err_q;
  logic                       wc_fatal_q;
  logic                       wc_illegal_s0;

  // BEAT ARITHMETIC
  logic      [    ADDR_W-1:0] size_bytes_mask_s0;
  logic      [    ADDR_W-1:0] aligned_addr_s0;
  logic      [    ADDR_W-1:0] step_mask_s0;
  logic      [    ADDR_W-1:0] next_addr_s0;
  logic      [AXI_STRB_W-1:0] size_lanes_s0;
  logic      [AXI_STRB_W-1:0] lane_mask_s0;
  logic      [AXI_STRB_W-1:0] beat_strb_s0;
  logic                       beat_last_s0;
  logic                       beat_piece_end_s0;
  logic                       beat_wlast_bad_s0;
  logic      [WORD_IDX_W-1:0] beat_word_s0;
  logic                       beat_half_s0;
  logic      [ACE_STRB_W-1:0] word_strb_s0;
  logic      [ACE_DATA_W-1:0] word_data_s0;

  // STAGING
  logic                       staging_valid_q;
  logic                       staging_closed_q;
  dev_word_t                  staging_word_q;
  dev_word_t                  staging_word_d;
  logic                       out_free_s0;
  logic                       staging_flush_closed_s0;
  logic                       staging_open_s0;
  logic                       staging_same_s0;
  logic                       staging_diff_s0;
  logic                       staging_ok_s0;
  logic                       staging_move_out_s0;

  // CONSUME
  logic                       consume_data_s0;
  logic                       consume_discard_s0;
  logic                       consume_s0;
  logic                       burst_done_s0;
  logic                       burst_load_s0;

  // W BUFFER
  assign wbuf_in_s0.data = dev_wdata;
  assign wbuf_in_s0.strb = dev_wstrb;
  assign wbuf_in_s0.last = dev_wlast;
  assign dev_wready = wbuf_open_q && (wbuf_count_q != WBUF_CNT_W'(WBUF_DEPTH));
  assign wbuf_push_s0 = dev_wvalid && dev_wready;
  assign wbuf_pop_s0 = consume_s0;
  assign wc_aw_beat_in_s0 = wbuf_push_s0;

  hb_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wbuf_push_s0),
      .in_ready (wbuf_in_ready_s0),
      .in_data  (wbuf_in_s0),
      .out_valid(wbuf_head_valid_s0),
      .out_ready(wbuf_pop_s0),
      .out_data (wbuf_head_s0),
      .count_q  (wbuf_count_q)
  );

  // The FIFO count reads empty in reset, so WREADY also waits for this flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_open_q <= 1'b0;
    end else begin
      wbuf_open_q <= 1'b1;
    end
  end

  // BEAT ADDRESS AND LANES
  assign size_bytes_mask_s0 = size_mask(wc_burst_q.size[1:0]);
  assign aligned_addr_s0 = wc_addr_q & ~size_bytes_mask_s0;
  assign step_mask_s0 = wc_burst_q.wrap ? ADDR_W'(wc_burst_q.wrap_mask) : '1;
  assign next_addr_s0 = step_addr(aligned_addr_s0, step_mask_s0, size_bytes_mask_s0 + 1'b1);
  assign size_lanes_s0 =
      AXI_STRB_W'(~({(2 * AXI_STRB_W) {1'b1}} << (4'd1 << wc_burst_q.size[1:0])));
  assign lane_mask_s0 = (size_lanes_s0 << aligned_addr_s0[2:0])
      & ({AXI_STRB_W{1'b1}} << wc_addr_q[2:0]);
  assign beat_strb_s0 = wbuf_head_s0.strb & lane_mask_s0;
  assign beat_last_s0 = (wc_left_q == '0);
  assign beat_piece_end_s0 = beat_last_s0 ||
      (next_addr_s0[ADDR_W-1:LINE_OFS_W] != wc_addr_q[ADDR_W-1:LINE_OFS_W]);
  assign beat_wlast_bad_s0 = (wbuf_head_s0.last != beat_last_s0);
  assign beat_word_s0 = wc_addr_q[LINE_OFS_W-1:4];
  assign beat_half_s0 = wc_addr_q[3];
  assign word_strb_s0 = beat_half_s0 ? {beat_strb_s0, {AXI_STRB_W{1'b0}}}
      : {{AXI_STRB_W{1'b0}}, beat_strb_s0};
  assign word_data_s0 = beat_half_s0 ? {wbuf_head_s0.data, {AXI_DATA_W{1'b0}}} :
      {{AXI_DATA_W{1'b0}}, wbuf_head_s0.data};

  // STAGING DECISION
  assign out_free_s0 = !ing_lb_word_valid_q || lb_ing_word_ready_s0;
  assign staging_flush_closed_s0 = staging_valid_q && staging_closed_q && out_free_s0;
  assign staging_open_s0 = staging_valid_q && !staging_closed_q;
  assign staging_same_s0 = staging_open_s0 && (staging_word_q.word == beat_word_s0);
  assign staging_diff_s0 = staging_open_s0 && (staging_word_q.word != beat_word_s0);
  assign staging_ok_s0 = !staging_valid_q || staging_flush_closed_s0 || staging_same_s0
      || (staging_diff_s0 && out_free_s0);
  assign staging_move_out_s0 = staging_flush_closed_s0 || (consume_data_s0 && staging_diff_s0);

  // CONSUME
  assign wc_illegal_s0 = !(wc_state_q inside {WC_IDLE, WC_DATA, WC_DISCARD});
  assign consume_data_s0 = (wc_state_q == WC_DATA) && wbuf_head_valid_s0 && pq_wc_valid_s0
      && staging_ok_s0;
  assign consume_discard_s0 = (wc_state_q == WC_DISCARD) && wbuf_head_valid_s0;
  assign consume_s0 = consume_data_s0 || consume_discard_s0;
  assign burst_done_s0 = consume_s0 && beat_last_s0;
  assign burst_load_s0 = ((wc_state_q == WC_IDLE) || burst_done_s0) && aw_wc_valid_s0;
  assign wc_aw_pop_s0 = burst_load_s0;
  assign wc_pq_pop_s0 = consume_data_s0 && beat_piece_end_s0;
  assign wc_pg_beat_done_s0 = consume_data_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_state_q     <= WC_IDLE;
      wc_burst_q     <= '0;
      wc_addr_q      <= '0;
      wc_left_q      <= '0;
      wc_wlast_err_q <= 1'b0;
    end else begin
      if (burst_load_s0) begin
        wc_state_q     <= (aw_wc_burst_s0.resp == RESP_OKAY) ? WC_DATA : WC_DISCARD;
        wc_burst_q     <= aw_wc_burst_s0;
        wc_addr_q      <= aw_wc_burst_s0.addr;
        wc_left_q      <= aw_wc_burst_s0.len;
        wc_wlast_err_q <= 1'b0;
      end else if (burst_done_s0) begin
        wc_state_q <= WC_IDLE;
      end else if (consume_s0) begin
        wc_addr_q      <= next_addr_s0;
        wc_left_q      <= wc_left_q - 1'b1;
        wc_wlast_err_q <= wc_wlast_err_q || beat_wlast_bad_s0;
      end
    end
  end

  // NEW OR MERGED WORD
  always_comb begin
    staging_word_d = staging_same_s0 ? staging_word_q : '0;
    staging_word_d.trk = pq_wc_place_s0.trk;
    staging_word_d.line = pq_wc_place_s0.line;
    staging_word_d.line_onehot = NUM_LINES'(1) << pq_wc_place_s0.line;
    staging_word_d.word = beat_word_s0;
    staging_word_d.word_onehot = WORDS_PER_LINE'(1) << beat_word_s0;
    for (int unsigned b = 0; b < ACE_STRB_W; b++) begin
      if (word_strb_s0[b]) staging_word_d.data[b*8+:8] = word_data_s0[b*8+:8];
    end
    staging_word_d.strb = staging_word_d.strb | word_strb_s0;
    staging_word_d.piece_end = beat_piece_end_s0;
    staging_word_d.burst_err = beat_last_s0 && (wc_wlast_err_q || beat_wlast_bad_s0);
  end

  // STAGING AND OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_valid_q     <= 1'b0;
      staging_closed_q    <= 1'b0;
      staging_word_q      <= '0;
      ing_lb_word_valid_q <= 1'b0;
      ing_lb_word_q       <= '0;
    end else begin
      if (consume_data_s0) begin
        staging_valid_q  <= 1'b1;
        staging_closed_q <= beat_piece_end_s0;
        staging_word_q   <= staging_word_d;
      end else if (staging_flush_closed_s0) begin
        staging_valid_q  <= 1'b0;
        staging_closed_q <= 1'b0;
      end

      if (staging_move_out_s0) begin
        ing_lb_word_valid_q <= 1'b1;
        ing_lb_word_q       <= staging_word_q;
      end else if (lb_ing_word_ready_s0) begin
        ing_lb_word_valid_q <= 1'b0;
      end
    end
  end

  // ERROR BURST BEATS TAKEN
  assign wc_bq_done_valid_s0 = consume_discard_s0 && beat_last_s0;
  assign wc_bq_done_idx_s0   = wc_burst_q.bq;

  // ERROR EVENTS
  // An illegal consumer state stops the port until reset and is reported once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wc_fatal_q <= 1'b0;
    end else if (wc_illegal_s0) begin
      wc_fatal_q <= 1'b1;
    end
  end

  always_comb begin
    wc_port_err_s0      = '0;
    wc_port_err_s0.port = PORT_IDX_W'(PORT);
    wc_port_err_s0.id   = wc_burst_q.id;
    wc_port_err_s0.addr = wc_burst_q.addr;
    if (wc_illegal_s0 && !wc_fatal_q) begin
      wc_port_err_s0.valid = 1'b1;
      wc_port_err_s0.code  = ERR_FATAL_STATE;
    end else if (consume_data_s0 && beat_last_s0 && (wc_wlast_err_q || beat_wlast_bad_s0)) begin
      wc_port_err_s0.valid = 1'b1;
      wc_port_err_s0.code  = ERR_WLAST;
    end
  end

  assign wc_port_busy_s0 = (wc_state_q != WC_IDLE) || staging_valid_q || ing_lb_word_valid_q;

endmodule
