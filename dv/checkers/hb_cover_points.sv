// Cover points of the test plan, reported by make coverage.
module hb_cover_points
  import hb_pkg::*;
  import hb_ingress_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DEVICE AND ACE PORTS
    input logic [NUM_PORTS-1:0] dev_awvalid,
    input logic [NUM_PORTS-1:0] dev_awready,
    input logic                 ace_acvalid,
    input logic                 ace_acready,
    input logic [          3:0] ace_acsnoop,

    // INGRESS
    input logic [NUM_PORTS-1:0][   OWED_CNT_W-1:0] ing_owed_q,         // signed per port
    input logic [NUM_PORTS-1:0][       PEND_W-1:0] ing_pend_q,
    input logic [NUM_PORTS-1:0][PIECE_BEATS_W-1:0] ing_piece_beats_q,
    input logic [NUM_PORTS-1:0]                    ing_gen_run_q,
    input logic [NUM_PORTS-1:0]                    ing_dec_full_q,
    input logic [NUM_PORTS-1:0][     NC_CNT_W-1:0] ing_nc_count_q,
    input logic [NUM_PORTS-1:0][   WBUF_CNT_W-1:0] ing_wbuf_count_q,
    input logic [NUM_PORTS-1:0][     BQ_CNT_W-1:0] ing_bq_count_q,

    // TRACKER
    input logic       [NUM_PORTS-1:0]                  trk_lb_retire_valid_s0,
    input logic       [NUM_LINES-1:0]                  trk_lb_rack_hold_s0,
    input logic                                        lb_trk_alloc_valid_s0,
    input trk_alloc_t                                  lb_trk_alloc_s0,
    input logic       [  NUM_TRK-1:0]                  trk_poison_set_s0,
    input logic       [  NUM_TRK-1:0]                  trk_line_err_s0,
    input logic                                        trk_sticky_hit_s0,
    input logic       [NUM_PORTS-1:0]                  trk_port_sticky_q,
    input logic       [NUM_PORTS-1:0][AXI_NUM_IDS-1:0] trk_id_sticky_q,

    // LINE BUFFER
    input line_state_vec_t                   line_all_state_q,
    input line_mask_vec_t                    line_all_strb_q,
    input logic            [  NUM_LINES-1:0] trk_lb_line_ready_s0,
    input logic            [  NUM_LINES-1:0] trk_lb_line_data_done_s0,
    input logic                              place_valid_s0,
    input place_event_t                      place_s0,
    input logic            [  NUM_PORTS-1:0] ing_lb_piece_valid_q,
    input logic            [  NUM_PORTS-1:0] lb_ing_piece_ready_s0,
    input logic            [  NUM_PORTS-1:0] alloc_coh_hit_s0,
    input logic            [  NUM_PORTS-1:0] alloc_merge_s0,
    input logic                              lb_ace_own_valid_q,
    input own_req_t                          lb_ace_own_q,
    input logic                              ace_lb_own_ready_s0,
    input logic                              lb_ace_wr_valid_s0,
    input wr_req_t                           lb_ace_wr_q,
    input logic                              ace_lb_wr_ready_s0,
    input logic                              ace_lb_wr_resp_valid_q,
    input wr_resp_t                          ace_lb_wr_resp_q,
    input logic                              line_wr_cancel_s0,
    input logic            [  NUM_LINES-1:0] evict_line_close_s0,
    input logic            [  NUM_LINES-1:0] evict_idle_hit_s0,
    input logic            [  NUM_LINES-1:0] evict_low_water_pick_s0,
    input logic            [  NUM_LINES-1:0] evict_alloc_close_s0,
    input logic            [  NUM_LINES-1:0] evict_rd_close_q,
    input logic            [NUM_WINDOWS-1:0] reg_lb_close_windows_q,

    // SNOOP
    input logic [1:0] snp_hit_s1,   // none, owned, WriteBack issued, bad type
    input logic       snp_dirty_s1,

    // REGISTERS AND READS
    input logic                 apply_rejected_q,
    input logic                 apply_aborted_q,
    input logic                 apply_done_q,
    input logic                 apply_busy_s0,
    input logic [NUM_PORTS-1:0] reg_ing_quiesce_q,
    input logic [NUM_LINES-1:0] rdp_lb_line_close_s0
);

  localparam int unsigned NUM_SNOOP_TYPES = 8;
  localparam int unsigned NUM_SNOOP_STATES = 4;
  localparam logic [NUM_SNOOP_TYPES-1:0][3:0] SNOOP_TYPES = {
    ACSNOOP_MAKE_INVALID,
    ACSNOOP_CLEAN_INVALID,
    ACSNOOP_CLEAN_SHARED,
    ACSNOOP_READ_UNIQUE,
    ACSNOOP_READ_NOT_SHARED_DIRTY,
    ACSNOOP_READ_CLEAN,
    ACSNOOP_READ_SHARED,
    ACSNOOP_READ_ONCE
  };
  localparam logic [1:0] HIT_NONE = 2'd0;
  localparam logic [1:0] HIT_OWNED = 2'd1;
  localparam logic [1:0] HIT_WB_ISSUED = 2'd2;

  // OWNERSHIP REQUESTS
  make_unique_head_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_ace_own_valid_q && ace_lb_own_ready_s0 && (lb_ace_own_q.op == OWN_MAKE_UNIQUE));

  logic [NUM_LINES-1:0] head_missing_strobe_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      head_missing_strobe_s0[l] = (line_all_state_q[l] == LINE_WAIT_DATA)
          && trk_lb_line_data_done_s0[l] && trk_lb_line_ready_s0[l] && (line_all_strb_q[l] != '1);
    end
  end

  read_unique_fallback_c :
  cover property (@(posedge clk) disable iff (!rst_n) head_missing_strobe_s0 != '0);

  // RACK HOLD LENGTH
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_rack
    rack_hold_one_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        !trk_lb_rack_hold_s0[l] ##1 trk_lb_rack_hold_s0[l] ##1 !trk_lb_rack_hold_s0[l]);

    rack_hold_long_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        !trk_lb_rack_hold_s0[l] ##1 trk_lb_rack_hold_s0[l] [* 5]);
  end

  // INGRESS CAPS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    owed_cap_c :
    cover property (@(posedge clk) disable iff (!rst_n) $signed(
        ing_owed_q[p]
    ) >= $signed(
        OWED_CNT_W'(OWED_BEATS_MAX)
    ));

    ahead_cap_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        ing_gen_run_q[p] && (ing_pend_q[p] != '0)
        && ((PEND_W + 1)'(ing_pend_q[p]) + (PEND_W + 1)'(ing_piece_beats_q[p])
        > (PEND_W + 1)'(AHEAD_BEATS_MAX)));

    nc_burst_limit_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        dev_awvalid[p] && !ing_dec_full_q[p]
        && (ing_nc_count_q[p] >= NC_CNT_W'(NC_BURSTS_MAX)));

    wbuf_full_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        ing_wbuf_count_q[p] == WBUF_CNT_W'(WBUF_DEPTH));

    bq_full_c :
    cover property (@(posedge clk) disable iff (!rst_n) ing_bq_count_q[p] == BQ_CNT_W'(BQ_DEPTH));

    // Another port places while this one waits on uncommitted bytes of its line
    overlap_wait_other_places_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        ing_lb_piece_valid_q[p] && !lb_ing_piece_ready_s0[p] && alloc_coh_hit_s0[p]
        && !alloc_merge_s0[p] && lb_trk_alloc_valid_s0 && (lb_trk_alloc_s0.port != PORT_IDX_W'(p)));

    apply_other_port_traffic_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        apply_busy_s0 && (reg_ing_quiesce_q != '0) && !reg_ing_quiesce_q[p]
        && dev_awvalid[p] && dev_awready[p]);
  end

  // RETIRE
  both_ports_retire_c :
  cover property (@(posedge clk) disable iff (!rst_n) trk_lb_retire_valid_s0 == '1);

  // MERGE TARGETS
  line_state_e place_state_s0;
  logic        place_merge_s0;

  assign place_state_s0 = line_all_state_q[place_s0.line];
  assign place_merge_s0 = place_valid_s0 && !place_s0.is_new;

  merge_requesting_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      place_merge_s0 && ((place_state_s0 == LINE_REQUEST) || (place_state_s0 == LINE_REQUESTED)));

  merge_owned_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      place_merge_s0 && (place_state_s0 == LINE_OWNED));

  merge_lost_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      place_merge_s0 && (place_state_s0 == LINE_LOST));

  // DROPS
  // Poison moves one dependency level per cycle, so three spreading cycles in a
  // row reach a third level.
  logic poison_spread_s0;

  assign poison_spread_s0 = (trk_poison_set_s0 & ~trk_line_err_s0) != '0;

  drop_three_levels_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      poison_spread_s0 ##1 poison_spread_s0 ##1 poison_spread_s0);

  sticky_drop_c :
  cover property (@(posedge clk) disable iff (!rst_n) lb_trk_alloc_valid_s0 && trk_sticky_hit_s0);

  strict_marked_id_drop_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_trk_alloc_valid_s0 && lb_trk_alloc_s0.piece.strict
      && !trk_port_sticky_q[lb_trk_alloc_s0.port]
      && !trk_id_sticky_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.id]
      && (trk_id_sticky_q[lb_trk_alloc_s0.port] != '0));

  // EVICTION
  logic [NUM_LINES-1:0] close_other_s0;

  assign close_other_s0 = evict_line_close_s0 & ~evict_idle_hit_s0 & ~evict_low_water_pick_s0
      & ~evict_alloc_close_s0 & ~evict_rd_close_q;

  evict_idle_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (evict_line_close_s0 & evict_idle_hit_s0) != '0);

  evict_low_water_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (evict_line_close_s0 & evict_low_water_pick_s0) != '0);

  evict_alloc_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (evict_line_close_s0 & evict_alloc_close_s0) != '0);

  evict_read_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (evict_line_close_s0 & evict_rd_close_q) != '0);

  evict_window_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (reg_lb_close_windows_q != '0) && (close_other_s0 != '0));

  evict_issued_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0 && (lb_ace_wr_q.op == WR_EVICT));

  write_back_error_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      ace_lb_wr_resp_valid_q && (ace_lb_wr_resp_q.err_onehot != '0));

  // SNOOPS
  // States: no hit, owned clean, owned dirty, WriteBack issued
  logic [NUM_SNOOP_STATES-1:0] snoop_state_s1;

  assign snoop_state_s1 = {
    snp_hit_s1 == HIT_WB_ISSUED,
    (snp_hit_s1 == HIT_OWNED) && snp_dirty_s1,
    (snp_hit_s1 == HIT_OWNED) && !snp_dirty_s1,
    snp_hit_s1 == HIT_NONE
  };

  for (genvar t = 0; t < NUM_SNOOP_TYPES; t++) begin : g_snoop_type
    for (genvar s = 0; s < NUM_SNOOP_STATES; s++) begin : g_state
      snoop_type_state_c :
      cover property (@(posedge clk) disable iff (!rst_n) $past(
          ace_acvalid && ace_acready && (ace_acsnoop == SNOOP_TYPES[t])
      ) && snoop_state_s1[s]);
    end
  end

  eviction_cancelled_c :
  cover property (@(posedge clk) disable iff (!rst_n) line_wr_cancel_s0);

  snoop_meets_write_back_c :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      ace_acvalid && ace_acready
  ) && (snp_hit_s1 == HIT_WB_ISSUED));

  // APPLY OUTCOMES
  apply_rejected_c :
  cover property (@(posedge clk) disable iff (!rst_n) apply_rejected_q);

  apply_aborted_c :
  cover property (@(posedge clk) disable iff (!rst_n) apply_aborted_q);

  apply_completed_c :
  cover property (@(posedge clk) disable iff (!rst_n) apply_done_q);

  // READS
  read_closes_held_line_c :
  cover property (@(posedge clk) disable iff (!rst_n) rdp_lb_line_close_s0 != '0);

endmodule

bind hb_iocb hb_cover_points u_hb_cover_points (
    .clk(clk),
    .rst_n(rst_sync_n),
    .dev_awvalid(dev_awvalid),
    .dev_awready(dev_awready),
    .ace_acvalid(ace_acvalid),
    .ace_acready(ace_acready),
    .ace_acsnoop(ace_acsnoop),
    .ing_owed_q({u_ingress.g_port[1].u_port.aw_owed_q, u_ingress.g_port[0].u_port.aw_owed_q}),
    .ing_pend_q({
      u_ingress.g_port[1].u_port.u_piece.pend_q, u_ingress.g_port[0].u_port.u_piece.pend_q
    }),
    .ing_piece_beats_q({
      u_ingress.g_port[1].u_port.u_piece.piece_beats_q,
      u_ingress.g_port[0].u_port.u_piece.piece_beats_q
    }),
    .ing_gen_run_q({
      u_ingress.g_port[1].u_port.u_piece.gen_run_q, u_ingress.g_port[0].u_port.u_piece.gen_run_q
    }),
    .ing_dec_full_q({
      u_ingress.g_port[1].u_port.aw_dec_full_q, u_ingress.g_port[0].u_port.aw_dec_full_q
    }),
    .ing_nc_count_q({
      u_ingress.g_port[1].u_port.u_aw.nc_count_q, u_ingress.g_port[0].u_port.u_aw.nc_count_q
    }),
    .ing_wbuf_count_q({
      u_ingress.g_port[1].u_port.u_wpath.wbuf_count_q,
      u_ingress.g_port[0].u_port.u_wpath.wbuf_count_q
    }),
    .ing_bq_count_q({
      u_ingress.g_port[1].u_port.u_bq.count_q, u_ingress.g_port[0].u_port.u_bq.count_q
    }),
    .trk_lb_retire_valid_s0(trk_lb_retire_valid_s0),
    .trk_lb_rack_hold_s0(trk_lb_rack_hold_s0),
    .lb_trk_alloc_valid_s0(lb_trk_alloc_valid_s0),
    .lb_trk_alloc_s0(lb_trk_alloc_s0),
    .trk_poison_set_s0(u_tracker.poison_set_s0),
    .trk_line_err_s0(u_tracker.line_err_s0),
    .trk_sticky_hit_s0(u_tracker.alloc_sticky_hit_s0),
    .trk_port_sticky_q(u_tracker.port_sticky_q),
    .trk_id_sticky_q(u_tracker.id_sticky_q),
    .line_all_state_q(u_line_buffer.line_all_state_q),
    .line_all_strb_q(u_line_buffer.line_all_strb_q),
    .trk_lb_line_ready_s0(trk_lb_line_ready_s0),
    .trk_lb_line_data_done_s0(trk_lb_line_data_done_s0),
    .place_valid_s0(u_line_buffer.alloc_line_place_valid_s0),
    .place_s0(u_line_buffer.alloc_line_place_s0),
    .ing_lb_piece_valid_q(ing_lb_piece_valid_q),
    .lb_ing_piece_ready_s0(lb_ing_piece_ready_s0),
    .alloc_coh_hit_s0({|u_line_buffer.u_alloc.coh_hit_s0[1], |u_line_buffer.u_alloc.coh_hit_s0[0]}),
    .alloc_merge_s0(u_line_buffer.u_alloc.merge_s0),
    .lb_ace_own_valid_q(lb_ace_own_valid_q),
    .lb_ace_own_q(lb_ace_own_q),
    .ace_lb_own_ready_s0(ace_lb_own_ready_s0),
    .lb_ace_wr_valid_s0(lb_ace_wr_valid_s0),
    .lb_ace_wr_q(lb_ace_wr_q),
    .ace_lb_wr_ready_s0(ace_lb_wr_ready_s0),
    .ace_lb_wr_resp_valid_q(ace_lb_wr_resp_valid_q),
    .ace_lb_wr_resp_q(ace_lb_wr_resp_q),
    .line_wr_cancel_s0(u_line_buffer.line_wr_cancel_s0),
    .evict_line_close_s0(u_line_buffer.u_evict.evict_line_close_s0),
    .evict_idle_hit_s0(u_line_buffer.u_evict.idle_hit_s0),
    .evict_low_water_pick_s0(u_line_buffer.u_evict.low_water_pick_s0),
    .evict_alloc_close_s0(u_line_buffer.u_evict.alloc_evict_close_s0),
    .evict_rd_close_q(u_line_buffer.u_evict.line_all_rd_close_q),
    .reg_lb_close_windows_q(reg_lb_close_windows_q),
    .snp_hit_s1(u_snoop.lookup_s1.hit),
    .snp_dirty_s1(u_snoop.lookup_s1.dirty),
    .apply_rejected_q(u_regs.u_apply.apply_rejected_q),
    .apply_aborted_q(u_regs.u_apply.apply_aborted_q),
    .apply_done_q(u_regs.u_apply.apply_done_q),
    .apply_busy_s0(u_regs.u_apply.state_q != 3'd0),
    .reg_ing_quiesce_q(reg_ing_quiesce_q),
    .rdp_lb_line_close_s0(rdp_lb_line_close_s0)
);
