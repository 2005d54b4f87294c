// Formal harness of write responses and data beats across the ingress and the tracker.
module hb_ingress_trk_formal
  import hb_pkg::*;
  import hb_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] dev_awvalid,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] dev_awid,
    input logic [NUM_PORTS-1:0][ADDR_W-1:0] dev_awaddr,
    input logic [NUM_PORTS-1:0][7:0] dev_awlen,
    input logic [NUM_PORTS-1:0][2:0] dev_awsize,
    input logic [NUM_PORTS-1:0][1:0] dev_awburst,
    input logic [NUM_PORTS-1:0] dev_wvalid,
    input logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] dev_wdata,
    input logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] dev_wstrb,
    input logic [NUM_PORTS-1:0] dev_wlast,
    input logic [NUM_PORTS-1:0] dev_bready,
    input window_table_t reg_all_windows_q,
    input logic [NUM_PORTS-1:0] reg_all_port_enable_q,
    input logic [NUM_PORTS-1:0] reg_ing_quiesce_q,
    input logic [NUM_PORTS-1:0] lb_ing_piece_ready_s0,
    input logic [LINE_IDX_W-1:0] place_line_s0,
    input logic [NUM_PORTS-1:0] lb_ing_word_ready_s0,
    input logic [NUM_LINES-1:0] lb_trk_commit_ok_q,
    input logic [NUM_LINES-1:0] lb_trk_line_err_q,
    input logic [NUM_LINES-1:0] lb_trk_owned_set_q,
    input logic [NUM_PORTS-1:0] reg_trk_drop_clear_q,
    input logic [AXI_DATA_W-1:0] watch_data,  // marks the watched W beat
    input logic [15:0] watch_beat,  // index of that beat on port 0
    input logic watch_aw_pick
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BEAT_W = 16;
  localparam int unsigned HALF_BYTES = AXI_STRB_W;

  // DUT OUTPUTS
  logic [NUM_PORTS-1:0] dev_awready;
  logic [NUM_PORTS-1:0] dev_wready;
  logic [NUM_PORTS-1:0] dev_bvalid;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] dev_bid;
  logic [NUM_PORTS-1:0][1:0] dev_bresp;
  logic [NUM_PORTS-1:0] dev_arready;
  logic [NUM_PORTS-1:0] ing_lb_piece_valid_q;
  piece_t [NUM_PORTS-1:0] ing_lb_piece_q;
  place_t lb_ing_place_s0;
  logic [NUM_PORTS-1:0] ing_lb_word_valid_q;
  dev_word_t [NUM_PORTS-1:0] ing_lb_word_q;
  logic [NUM_PORTS-1:0] trk_ing_retire_valid_s0;
  piece_retire_t [NUM_PORTS-1:0] trk_ing_retire_s0;
  logic [NUM_PORTS-1:0] ing_rdp_req_valid_q;
  rd_req_t [NUM_PORTS-1:0] ing_rdp_req_q;
  logic [NUM_PORTS-1:0] ing_reg_port_idle_s0;
  err_event_t [NUM_PORTS-1:0] ing_reg_err_q;
  logic lb_trk_alloc_valid_s0;
  trk_alloc_t lb_trk_alloc_s0;
  logic trk_lb_free_valid_q;
  logic [TRK_IDX_W-1:0] trk_lb_free_idx_q;
  logic [NUM_PORTS-1:0] trk_lb_retire_valid_s0;
  retire_t [NUM_PORTS-1:0] trk_lb_retire_s0;
  logic [NUM_LINES-1:0] trk_lb_line_head_s0;
  logic [NUM_LINES-1:0] trk_lb_line_ready_s0;
  logic [NUM_LINES-1:0] trk_lb_line_data_done_s0;
  logic [NUM_LINES-1:0] trk_lb_rack_hold_s0;
  logic [NUM_PORTS-1:0] trk_reg_port_busy_s0;
  logic [NUM_PORTS-1:0] trk_reg_drop_sticky_q;
  err_event_t trk_reg_err_q;

  // ENVIRONMENT STATE
  logic init_q = 1'b1;
  logic [NUM_PORTS-1:0] aw_held_q;
  logic [NUM_PORTS-1:0] w_held_q;
  logic [NUM_PORTS-1:0] b_held_q;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] aw_id_q;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] aw_addr_q;
  logic [NUM_PORTS-1:0][7:0] aw_len_q;
  logic [NUM_PORTS-1:0][2:0] aw_size_q;
  logic [NUM_PORTS-1:0][1:0] aw_burst_q;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] w_data_q;
  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] w_strb_q;
  logic [NUM_PORTS-1:0] w_last_q;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0] b_id_q;
  logic [NUM_PORTS-1:0][1:0] b_resp_q;
  window_table_t windows_prev_q;
  logic [NUM_PORTS-1:0] enable_prev_q;
  logic [NUM_LINES-1:0] line_err_prev_q;

  // RESPONSE SHADOW
  logic [NUM_PORTS-1:0][AXI_NUM_IDS-1:0][COUNT_W-1:0] owed_b_q;  // accepted AW without B
  logic [NUM_PORTS-1:0][COUNT_W-1:0] owed_port_b_q;  // the same over all IDs
  logic [NUM_PORTS-1:0][COUNT_W-1:0] owed_pieces_q;  // good bursts whose last piece is not out
  logic [NUM_PORTS-1:0] settled_q;  // idle in the previous cycle too
  logic [NUM_PORTS-1:0] idle_prev_q;  // ingress idle in the previous cycle
  logic [NUM_PORTS-1:0][1:0] quiesce_prev_q;  // quiesce in the two previous cycles

  // WATCHED BURST ON PORT 0
  logic watch_live_q;
  logic watch_b_done_q;
  logic watch_pieces_done_q;
  logic [AXI_ID_W-1:0] watch_id_q;
  class_e watch_class_q;
  burst_view_t watch_dec_q;
  logic [COUNT_W-1:0] watch_b_ahead_q;
  logic [COUNT_W-1:0] watch_pieces_ahead_q;
  logic [NUM_TRK-1:0] watch_trk_q;  // tracker entries holding a piece of the watched burst

  // PIECES IN THE TRACKER
  logic [NUM_TRK-1:0] entry_live_q;
  logic [NUM_TRK-1:0] entry_open_q;  // its burst has more pieces to come
  logic [NUM_TRK-1:0][PORT_IDX_W-1:0] entry_port_q;
  logic [NUM_TRK-1:0][BQ_IDX_W-1:0] entry_bq_q;
  logic [1:0] watch_piece_count_q;  // pieces placed, saturating

  // WATCHED BEAT ON PORT 0
  logic [AXI_DATA_W-1:0] watch_data_q;
  logic [BEAT_W-1:0] watch_beat_q;
  logic [BEAT_W-1:0] beats_in_q;  // W beats accepted
  logic [BEAT_W-1:0] beats_owed_q;  // W beats announced by AW
  logic beat_known_q;  // the burst of the watched beat is accepted
  class_e beat_class_q;
  logic beat_full_q;  // full-width burst
  logic beat_seen_q;
  logic beat_all_strb_q;
  logic [1:0] beat_out_q;  // words that carried the watched beat

  // EVENTS
  logic [NUM_PORTS-1:0] aw_fire_s0;
  logic [NUM_PORTS-1:0] w_fire_s0;
  logic [NUM_PORTS-1:0] b_fire_s0;
  logic [NUM_PORTS-1:0] piece_fire_s0;
  logic [NUM_PORTS-1:0] word_fire_s0;
  class_e [NUM_PORTS-1:0] aw_class_s0;
  burst_view_t [NUM_PORTS-1:0] aw_dec_s0;
  logic [NUM_PORTS-1:0] affected_s0;
  logic config_change_s0;
  logic watch_aw_s0;
  logic [1:0] beat_hits_s0;

  // VIOLATIONS
  logic extra_b_bad_s0;
  logic lost_b_bad_s0;
  logic b_order_bad_s0;
  logic b_early_bad_s0;
  logic piece_table_bad_s0;
  logic bq_shared_bad_s0;
  logic beat_twice_bad_s0;
  logic beat_lost_bad_s0;
  logic extra_b_bad_q;
  logic lost_b_bad_q;
  logic b_order_bad_q;
  logic b_early_bad_q;
  logic piece_table_bad_q;
  logic bq_shared_bad_q;
  logic beat_twice_bad_q;
  logic beat_lost_bad_q;

  // REACHABILITY
  logic watch_b_check_s0;  // B of the watched burst, checked against its class
  logic watch_piece_check_s0;  // first piece of the watched burst, checked against the table
  logic watch_piece_s0;  // a piece of the watched burst is placed
  logic watch_b_head_s0;  // the B on offer is the watched burst's
  logic beat_delivered_s0;  // watched beat delivered once by a port idle for two cycles

  hb_ingress u_ing (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .dev_awvalid            (dev_awvalid),
      .dev_awready            (dev_awready),
      .dev_awid               (dev_awid),
      .dev_awaddr             (dev_awaddr),
      .dev_awlen              (dev_awlen),
      .dev_awsize             (dev_awsize),
      .dev_awburst            (dev_awburst),
      .dev_awlock             ('0),
      .dev_awcache            ('0),
      .dev_awprot             ('0),
      .dev_wvalid             (dev_wvalid),
      .dev_wready             (dev_wready),
      .dev_wdata              (dev_wdata),
      .dev_wstrb              (dev_wstrb),
      .dev_wlast              (dev_wlast),
      .dev_bvalid             (dev_bvalid),
      .dev_bready             (dev_bready),
      .dev_bid                (dev_bid),
      .dev_bresp              (dev_bresp),
      .dev_arvalid            ('0),
      .dev_arready            (dev_arready),
      .dev_arid               ('0),
      .dev_araddr             ('0),
      .dev_arlen              ('0),
      .dev_arsize             ('0),
      .dev_arburst            ('0),
      .dev_arlock             ('0),
      .dev_arcache            ('0),
      .dev_arprot             ('0),
      .reg_all_windows_q      (reg_all_windows_q),
      .reg_all_port_enable_q  (reg_all_port_enable_q),
      .reg_ing_quiesce_q      (reg_ing_quiesce_q),
      .ing_lb_piece_valid_q   (ing_lb_piece_valid_q),
      .ing_lb_piece_q         (ing_lb_piece_q),
      .lb_ing_piece_ready_s0  (lb_ing_piece_ready_s0),
      .lb_ing_place_s0        (lb_ing_place_s0),
      .ing_lb_word_valid_q    (ing_lb_word_valid_q),
      .ing_lb_word_q          (ing_lb_word_q),
      .lb_ing_word_ready_s0   (lb_ing_word_ready_s0),
      .trk_ing_retire_valid_s0(trk_ing_retire_valid_s0),
      .trk_ing_retire_s0      (trk_ing_retire_s0),
      .ing_rdp_req_valid_q    (ing_rdp_req_valid_q),
      .ing_rdp_req_q          (ing_rdp_req_q),
      .rdp_ing_req_ready_s0   ('0),
      .ing_reg_port_idle_s0   (ing_reg_port_idle_s0),
      .ing_reg_err_q          (ing_reg_err_q)
  );

  hb_tracker u_trk (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lb_trk_alloc_valid_s0   (lb_trk_alloc_valid_s0),
      .lb_trk_alloc_s0         (lb_trk_alloc_s0),
      .trk_lb_free_valid_q     (trk_lb_free_valid_q),
      .trk_lb_free_idx_q       (trk_lb_free_idx_q),
      .ing_trk_word_fire_s0    (word_fire_s0),
      .ing_trk_word_q          (ing_lb_word_q),
      .lb_trk_commit_ok_q      (lb_trk_commit_ok_q),
      .lb_trk_line_err_q       (lb_trk_line_err_q),
      .lb_trk_owned_set_q      (lb_trk_owned_set_q),
      .trk_lb_retire_valid_s0  (trk_lb_retire_valid_s0),
      .trk_lb_retire_s0        (trk_lb_retire_s0),
      .trk_ing_retire_valid_s0 (trk_ing_retire_valid_s0),
      .trk_ing_retire_s0       (trk_ing_retire_s0),
      .trk_lb_line_head_s0     (trk_lb_line_head_s0),
      .trk_lb_line_ready_s0    (trk_lb_line_ready_s0),
      .trk_lb_line_data_done_s0(trk_lb_line_data_done_s0),
      .trk_lb_rack_hold_s0     (trk_lb_rack_hold_s0),
      .reg_trk_drop_clear_q    (reg_trk_drop_clear_q),
      .trk_reg_port_busy_s0    (trk_reg_port_busy_s0),
      .trk_reg_drop_sticky_q   (trk_reg_drop_sticky_q),
      .trk_reg_err_q           (trk_reg_err_q)
  );

  // LINE BUFFER STAND-IN
  // The placement stage of the line buffer is replaced by free choices: one
  // piece per cycle into the free tracker entry, on any line.
  assign lb_ing_place_s0.trk   = trk_lb_free_idx_q;
  assign lb_ing_place_s0.line  = place_line_s0;
  assign lb_trk_alloc_valid_s0 = |piece_fire_s0;
  assign lb_trk_alloc_s0.port  = PORT_IDX_W'(piece_fire_s0[1]);
  assign lb_trk_alloc_s0.trk   = trk_lb_free_idx_q;
  assign lb_trk_alloc_s0.line  = place_line_s0;
  assign lb_trk_alloc_s0.piece = ing_lb_piece_q[piece_fire_s0[1]];

  // INDEPENDENT DECODE
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      aw_class_s0[p] = classify(
        reg_all_windows_q,
        reg_all_port_enable_q[p],
        dev_awaddr[p],
        dev_awlen[p],
        dev_awsize[p],
        dev_awburst[p],
        p,
        aw_dec_s0[p]
      );
    end
  end

  // EVENTS
  assign aw_fire_s0    = dev_awvalid & dev_awready;
  assign w_fire_s0     = dev_wvalid & dev_wready;
  assign b_fire_s0     = dev_bvalid & dev_bready;
  assign piece_fire_s0 = ing_lb_piece_valid_q & lb_ing_piece_ready_s0;
  assign word_fire_s0  = ing_lb_word_valid_q & lb_ing_word_ready_s0;
  assign watch_aw_s0   = watch_aw_pick && aw_fire_s0[0] && !watch_live_q;

  always_comb begin
    affected_s0 = reg_all_port_enable_q ^ enable_prev_q;
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      if (reg_all_windows_q[i] != windows_prev_q[i]) begin
        affected_s0 |= reg_all_windows_q[i].port_mask | windows_prev_q[i].port_mask;
      end
    end
    config_change_s0 = (reg_all_windows_q != windows_prev_q)
                     || (reg_all_port_enable_q != enable_prev_q);
  end

  // A word half carries the watched beat when every strobed byte matches it.
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      beat_hits_s0[h] = word_fire_s0[0] && (ing_lb_word_q[0].strb[h*HALF_BYTES+:HALF_BYTES] != '0);
      for (int unsigned b = 0; b < HALF_BYTES; b++) begin
        if (ing_lb_word_q[0].strb[h*HALF_BYTES+b]
            && (ing_lb_word_q[0].data[(h*HALF_BYTES+b)*8+:8] != watch_data[b*8+:8])) begin
          beat_hits_s0[h] = 1'b0;
        end
      end
    end
  end

  // INPUT CONSTRAINTS
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_axi
    // AW, W and B held stable until accepted
    always_comb begin
      if (rst_n && aw_held_q[p]) begin
        assume (dev_awvalid[p]);
        assume (dev_awid[p] == aw_id_q[p]);
        assume (dev_awaddr[p] == aw_addr_q[p]);
        assume (dev_awlen[p] == aw_len_q[p]);
        assume (dev_awsize[p] == aw_size_q[p]);
        assume (dev_awburst[p] == aw_burst_q[p]);
      end
      if (rst_n && w_held_q[p]) begin
        assume (dev_wvalid[p]);
        assume (dev_wdata[p] == w_data_q[p]);
        assume (dev_wstrb[p] == w_strb_q[p]);
        assume (dev_wlast[p] == w_last_q[p]);
      end
    end

    // INCR bursts stay inside one 4 KB page
    always_comb begin
      if (dev_awvalid[p] && (dev_awburst[p] == BURST_INCR) && (dev_awsize[p] <= 3'd3)) begin
        assume ((13'(dev_awaddr[p][11:0] >> dev_awsize[p]) + 13'(dev_awlen[p]))
                < (13'd4096 >> dev_awsize[p]));
      end
    end

    // one piece placed per cycle, only into a free entry
    always_comb begin
      if (lb_ing_piece_ready_s0[p]) begin
        assume (ing_lb_piece_valid_q[p]);
        assume (trk_lb_free_valid_q);
      end
    end
  end

  always_comb begin
    assume (!(&lb_ing_piece_ready_s0));
    assume ((lb_trk_line_err_q & line_err_prev_q) == '0);
  end

  // B held stable until accepted is a DUT rule, so it is checked below
  // configuration changes only on quiesced, drained ports
  always_comb begin
    if (rst_n && !init_q) begin
      if (config_change_s0) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (affected_s0[p]) begin
            assume (reg_ing_quiesce_q[p] && (&quiesce_prev_q[p]));
            assume (settled_q[p] && ing_reg_port_idle_s0[p] && !trk_reg_port_busy_s0[p]);
          end
        end
      end
    end
  end

  // enabled windows never overlap
  always_comb begin
    for (int unsigned i = 0; i < NUM_WINDOWS; i++) begin
      for (int unsigned j = i + 1; j < NUM_WINDOWS; j++) begin
        assume (!(reg_all_windows_q[i].enable && reg_all_windows_q[j].enable
            && (reg_all_windows_q[i].base <= reg_all_windows_q[j].limit)
            && (reg_all_windows_q[j].base <= reg_all_windows_q[i].limit)));
      end
    end
  end

  // the watched beat alone carries the watched data
  always_ff @(posedge clk) begin
    watch_data_q <= watch_data;
    watch_beat_q <= watch_beat;
    if (!init_q) begin
      assume (watch_data == watch_data_q);
      assume (watch_beat == watch_beat_q);
    end
  end

  // Every other beat differs from it in every byte, which is enough because
  // the ingress never branches on data.
  always_comb begin
    if (w_fire_s0[0]) begin
      if (beats_in_q == watch_beat) begin
        assume (dev_wdata[0] == watch_data);
      end else begin
        for (int unsigned b = 0; b < HALF_BYTES; b++) begin
          assume (dev_wdata[0][b*8+:8] != watch_data[b*8+:8]);
        end
      end
    end
  end

  // ENVIRONMENT FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q       <= '0;
      w_held_q        <= '0;
      b_held_q        <= '0;
      aw_id_q         <= '0;
      aw_addr_q       <= '0;
      aw_len_q        <= '0;
      aw_size_q       <= '0;
      aw_burst_q      <= '0;
      w_data_q        <= '0;
      w_strb_q        <= '0;
      w_last_q        <= '0;
      b_id_q          <= '0;
      b_resp_q        <= '0;
      windows_prev_q  <= '0;
      enable_prev_q   <= '0;
      line_err_prev_q <= '0;
      settled_q       <= '0;
      idle_prev_q     <= '0;
      quiesce_prev_q  <= '0;
    end else begin
      aw_held_q       <= dev_awvalid & ~dev_awready;
      w_held_q        <= dev_wvalid & ~dev_wready;
      b_held_q        <= dev_bvalid & ~dev_bready;
      aw_id_q         <= dev_awid;
      aw_addr_q       <= dev_awaddr;
      aw_len_q        <= dev_awlen;
      aw_size_q       <= dev_awsize;
      aw_burst_q      <= dev_awburst;
      w_data_q        <= dev_wdata;
      w_strb_q        <= dev_wstrb;
      w_last_q        <= dev_wlast;
      b_id_q          <= dev_bid;
      b_resp_q        <= dev_bresp;
      windows_prev_q  <= reg_all_windows_q;
      enable_prev_q   <= reg_all_port_enable_q;
      line_err_prev_q <= lb_trk_line_err_q;
      settled_q       <= ing_reg_port_idle_s0 & ~trk_reg_port_busy_s0 & ~dev_bvalid;
      idle_prev_q     <= ing_reg_port_idle_s0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        quiesce_prev_q[p] <= {quiesce_prev_q[p][0], reg_ing_quiesce_q[p]};
      end
    end
  end

  // RESPONSE SHADOW FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_b_q      <= '0;
      owed_port_b_q <= '0;
      owed_pieces_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned id = 0; id < AXI_NUM_IDS; id++) begin
          owed_b_q[p][id] <= owed_b_q[p][id]
              + COUNT_W'(aw_fire_s0[p] && (dev_awid[p] == AXI_ID_W'(id)))
              - COUNT_W'(b_fire_s0[p] && (dev_bid[p] == AXI_ID_W'(id)));
        end
        owed_port_b_q[p] <= owed_port_b_q[p] + COUNT_W'(aw_fire_s0[p]) - COUNT_W'(b_fire_s0[p]);
        owed_pieces_q[p] <= owed_pieces_q[p]
            + COUNT_W'(aw_fire_s0[p] && (aw_class_s0[p] == CLASS_GOOD))
            - COUNT_W'(piece_fire_s0[p] && ing_lb_piece_q[p].last);
      end
    end
  end

  // WATCHED BURST FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_live_q         <= 1'b0;
      watch_b_done_q       <= 1'b0;
      watch_pieces_done_q  <= 1'b0;
      watch_id_q           <= '0;
      watch_class_q        <= CLASS_GOOD;
      watch_dec_q          <= '0;
      watch_b_ahead_q      <= '0;
      watch_pieces_ahead_q <= '0;
    end else if (watch_aw_s0) begin
      watch_live_q <= 1'b1;
      watch_b_done_q <= 1'b0;
      watch_pieces_done_q <= (aw_class_s0[0] != CLASS_GOOD);
      watch_id_q <= dev_awid[0];
      watch_class_q <= aw_class_s0[0];
      watch_dec_q <= aw_dec_s0[0];
      watch_b_ahead_q <= owed_port_b_q[0] - COUNT_W'(b_fire_s0[0]);
      watch_pieces_ahead_q <= owed_pieces_q[0] - COUNT_W'(piece_fire_s0[0] && ing_lb_piece_q[0].last);
    end else if (watch_live_q) begin
      if (b_fire_s0[0]) begin
        if (watch_b_ahead_q != '0) watch_b_ahead_q <= watch_b_ahead_q - 1'b1;
        else watch_b_done_q <= 1'b1;
      end
      if (piece_fire_s0[0] && ing_lb_piece_q[0].last) begin
        if (watch_pieces_ahead_q != '0) watch_pieces_ahead_q <= watch_pieces_ahead_q - 1'b1;
        else watch_pieces_done_q <= 1'b1;
      end
      if (watch_b_done_q && watch_pieces_done_q) watch_live_q <= 1'b0;
    end
  end

  // B ENTRIES OF THE PIECES IN THE TRACKER
  // A piece is open while its port has not yet placed the last piece of its burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_live_q <= '0;
      entry_open_q <= '0;
      entry_port_q <= '0;
      entry_bq_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if (lb_trk_alloc_valid_s0 && (lb_trk_alloc_s0.trk == TRK_IDX_W'(i))) begin
          entry_live_q[i] <= 1'b1;
          entry_open_q[i] <= !lb_trk_alloc_s0.piece.last;
          entry_port_q[i] <= lb_trk_alloc_s0.port;
          entry_bq_q[i]   <= lb_trk_alloc_s0.piece.bq;
        end else begin
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            if (trk_lb_retire_valid_s0[p] && (trk_lb_retire_s0[p].trk == TRK_IDX_W'(i))) begin
              entry_live_q[i] <= 1'b0;
            end
          end
          if (lb_trk_alloc_valid_s0 && lb_trk_alloc_s0.piece.last
              && (entry_port_q[i] == lb_trk_alloc_s0.port)) begin
            entry_open_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // PIECES OF THE WATCHED BURST IN THE TRACKER
  // A retire clears its entry before a placement into the same entry sets it again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_trk_q         <= '0;
      watch_piece_count_q <= '0;
    end else if (watch_aw_s0) begin
      watch_trk_q         <= '0;
      watch_piece_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if ((trk_lb_retire_valid_s0[0] && (trk_lb_retire_s0[0].trk == TRK_IDX_W'(i)))
            || (watch_piece_s0 && (trk_lb_free_idx_q == TRK_IDX_W'(i)))) begin
          watch_trk_q[i] <= watch_piece_s0 && (trk_lb_free_idx_q == TRK_IDX_W'(i));
        end
      end
      if (watch_piece_s0 && (watch_piece_count_q != 2'd3)) begin
        watch_piece_count_q <= watch_piece_count_q + 1'b1;
      end
    end
  end

  // WATCHED BEAT FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_in_q      <= '0;
      beats_owed_q    <= '0;
      beat_known_q    <= 1'b0;
      beat_class_q    <= CLASS_GOOD;
      beat_full_q     <= 1'b0;
      beat_seen_q     <= 1'b0;
      beat_all_strb_q <= 1'b0;
      beat_out_q      <= '0;
    end else begin
      if (w_fire_s0[0]) beats_in_q <= beats_in_q + 1'b1;
      if (w_fire_s0[0] && (beats_in_q == watch_beat)) begin
        beat_seen_q     <= 1'b1;
        beat_all_strb_q <= &dev_wstrb[0];
      end
      if (aw_fire_s0[0]) begin
        beats_owed_q <= beats_owed_q + BEAT_W'(dev_awlen[0]) + 1'b1;
        if ((watch_beat >= beats_owed_q) && (watch_beat <= beats_owed_q + BEAT_W'(dev_awlen[0]))) begin
          beat_known_q <= 1'b1;
          beat_class_q <= aw_class_s0[0];
          beat_full_q  <= (dev_awsize[0] == 3'd3);
        end
      end
      beat_out_q <= beat_out_q + 2'(beat_hits_s0[0]) + 2'(beat_hits_s0[1]);
    end
  end

  // PROPERTY CHECKS
  always_comb begin
    extra_b_bad_s0 = 1'b0;
    lost_b_bad_s0  = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (dev_bvalid[p] && (owed_b_q[p][dev_bid[p]] == '0)) extra_b_bad_s0 = 1'b1;
      if (rst_n && b_held_q[p] && !(dev_bvalid[p] && (dev_bid[p] == b_id_q[p])
          && (dev_bresp[p] == b_resp_q[p]))) begin
        extra_b_bad_s0 = 1'b1;
      end
      if (settled_q[p] && ing_reg_port_idle_s0[p] && !trk_reg_port_busy_s0[p] && !dev_bvalid[p]
          && (owed_b_q[p] != '0)) begin
        lost_b_bad_s0 = 1'b1;
      end
    end

    b_order_bad_s0 = watch_b_check_s0 && (dev_bid[0] != watch_id_q);
    if (watch_b_check_s0) begin
      unique case (watch_class_q)
        CLASS_GOOD:
        b_order_bad_s0 |= (dev_bresp[0] == RESP_DECERR) || (dev_bresp[0] == RESP_EXOKAY);
        CLASS_DECERR: b_order_bad_s0 |= (dev_bresp[0] != RESP_DECERR);
        default: b_order_bad_s0 |= (dev_bresp[0] != RESP_SLVERR);
      endcase
    end

    // The B of the watched burst waits for its last piece and for every piece to retire.
    b_early_bad_s0   = watch_b_head_s0 && ((watch_trk_q != '0) || !watch_pieces_done_q);

    // The live pieces of a port share a B entry exactly when they belong to one burst, which
    // the tracker relies on to leave a non-coherent piece's own burst out of its row.
    bq_shared_bad_s0 = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (lb_trk_alloc_valid_s0 && entry_live_q[i] && (entry_port_q[i] == lb_trk_alloc_s0.port)
          && (entry_open_q[i] != (entry_bq_q[i] == lb_trk_alloc_s0.piece.bq))) begin
        bq_shared_bad_s0 = 1'b1;
      end
    end

    piece_table_bad_s0 = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (piece_fire_s0[p] && (owed_pieces_q[p] == '0)) piece_table_bad_s0 = 1'b1;
    end
    if (watch_live_q && !watch_pieces_done_q && piece_fire_s0[0] && (watch_pieces_ahead_q == '0)) begin
      if ((ing_lb_piece_q[0].id != watch_id_q) || (ing_lb_piece_q[0].window != watch_dec_q.window)
          || (ing_lb_piece_q[0].coherent != watch_dec_q.coherent)
          || (ing_lb_piece_q[0].strict != watch_dec_q.strict)) begin
        piece_table_bad_s0 = 1'b1;
      end
    end

    beat_twice_bad_s0 = (beat_out_q > 2'd1) || (beat_out_q == 2'd1 && (beat_hits_s0 != '0))
                      || (beat_hits_s0 == 2'b11)
                      || (beat_known_q && (beat_class_q != CLASS_GOOD) && (beat_hits_s0 != '0));
    beat_lost_bad_s0 = beat_seen_q && beat_known_q && (beat_class_q == CLASS_GOOD) && beat_full_q
                     && beat_all_strb_q && idle_prev_q[0] && ing_reg_port_idle_s0[0]
                     && (beat_out_q == '0);
  end

  // CHECKED EVENTS
  assign watch_b_head_s0 = watch_live_q && !watch_b_done_q && dev_bvalid[0]
      && (watch_b_ahead_q == '0);
  assign watch_b_check_s0 = watch_b_head_s0 && dev_bready[0];
  assign watch_piece_s0 = watch_live_q && !watch_pieces_done_q && piece_fire_s0[0]
      && (watch_pieces_ahead_q == '0);
  assign watch_piece_check_s0 = watch_piece_s0;
  assign beat_delivered_s0 = beat_seen_q && beat_known_q && (beat_class_q == CLASS_GOOD)
      && beat_full_q && beat_all_strb_q && idle_prev_q[0] && ing_reg_port_idle_s0[0]
      && (beat_out_q == 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extra_b_bad_q     <= 1'b0;
      lost_b_bad_q      <= 1'b0;
      b_order_bad_q     <= 1'b0;
      b_early_bad_q     <= 1'b0;
      piece_table_bad_q <= 1'b0;
      bq_shared_bad_q   <= 1'b0;
      beat_twice_bad_q  <= 1'b0;
      beat_lost_bad_q   <= 1'b0;
    end else begin
      extra_b_bad_q     <= extra_b_bad_s0;
      lost_b_bad_q      <= lost_b_bad_s0;
      b_order_bad_q     <= b_order_bad_s0;
      b_early_bad_q     <= b_early_bad_s0;
      piece_table_bad_q <= piece_table_bad_s0;
      bq_shared_bad_q   <= bq_shared_bad_s0;
      beat_twice_bad_q  <= beat_twice_bad_s0;
      beat_lost_bad_q   <= beat_lost_bad_s0;
    end
  end

  // PROPERTIES
  b_once_ap :
  assert property (@(posedge clk) !extra_b_bad_q);

  b_lost_ap :
  assert property (@(posedge clk) !lost_b_bad_q);

  b_order_ap :
  assert property (@(posedge clk) !b_order_bad_q);

  b_after_pieces_ap :
  assert property (@(posedge clk) !b_early_bad_q);

  bq_per_burst_ap :
  assert property (@(posedge clk) !bq_shared_bad_q);

  epoch_table_ap :
  assert property (@(posedge clk) !piece_table_bad_q);

  beat_once_ap :
  assert property (@(posedge clk) !beat_twice_bad_q);

  beat_lost_ap :
  assert property (@(posedge clk) !beat_lost_bad_q);

  // REACHABILITY
  decerr_b_checked_cp :
  cover property (@(posedge clk) rst_n && watch_b_check_s0 && (watch_class_q == CLASS_DECERR));

  good_b_checked_cp :
  cover property (@(posedge clk) rst_n && watch_b_check_s0 && (watch_class_q == CLASS_GOOD));

  multi_piece_b_checked_cp :
  cover property (@(posedge clk) rst_n && watch_b_check_s0 && (watch_piece_count_q >= 2'd2));

  piece_checked_cp :
  cover property (@(posedge clk) rst_n && watch_piece_check_s0);

  beat_delivered_cp :
  cover property (@(posedge clk) rst_n && beat_delivered_s0);

endmodule
