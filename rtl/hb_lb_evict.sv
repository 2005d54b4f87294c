// Eviction policy: idle counters, line closing and write request eligibility.
module hb_lb_evict
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE STATE
    input line_state_vec_t line_all_state_q,
    input line_tag_vec_t line_all_tag_q,
    input logic [NUM_LINES-1:0] line_all_span_empty_s0,
    input logic [NUM_LINES-1:0] line_all_written_full_s0,
    input logic [NUM_LINES-1:0] line_evict_activity_s0,  // placement or commit this cycle
    input logic [NUM_LINES-1:0] alloc_evict_close_s0,
    input logic [NUM_LINES-1:0] alloc_evict_hold_s0,
    input logic [NUM_LINES-1:0] line_all_rd_close_q,

    // TRACKER STATUS AND SETTINGS
    input logic       [  NUM_LINES-1:0] trk_lb_line_ready_s0,
    input logic       [NUM_WINDOWS-1:0] reg_lb_close_windows_q,
    input evict_cfg_t                   reg_lb_evict_cfg_q,

    // DECISIONS
    output logic [NUM_LINES-1:0] evict_alloc_full_s0,
    output logic [NUM_LINES-1:0] evict_line_close_s0,
    output logic [NUM_LINES-1:0] evict_wrq_wb_want_s0,  // WriteBack or Evict
    output logic [NUM_LINES-1:0] evict_wrq_nc_want_s0   // WriteNoSnoop
);

  localparam int unsigned COUNT_W = LINE_IDX_W + 1;
  localparam int unsigned IDLE_W = $bits(reg_lb_evict_cfg_q.idle_cycles);

  // IDLE COUNTERS
  // Activity restarts a counter one cycle late, because placements and
  // commits arrive at the end of the retire path. The hit is masked in that
  // cycle, so a count taken before the activity closes no line.
  logic [NUM_LINES-1:0][IDLE_W-1:0] idle_q;
  logic [NUM_LINES-1:0]             activity_q;
  logic [NUM_LINES-1:0]             idle_en_s0;
  logic [NUM_LINES-1:0][IDLE_W-1:0] idle_d_s0;
  logic [NUM_LINES-1:0]             idle_hit_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if ((line_all_state_q[l] != LINE_OWNED) || activity_q[l]) begin
        idle_en_s0[l] = (idle_q[l] != '0);
        idle_d_s0[l]  = '0;
      end else begin
        idle_en_s0[l] = (idle_q[l] != '1);
        idle_d_s0[l]  = idle_q[l] + 1'b1;
      end
      idle_hit_s0[l] = (reg_lb_evict_cfg_q.idle_cycles != '0)
          && (idle_q[l] >= reg_lb_evict_cfg_q.idle_cycles) && !activity_q[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q     <= '0;
      activity_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        if (idle_en_s0[l]) idle_q[l] <= idle_d_s0[l];
        if (line_evict_activity_s0[l] || activity_q[l]) activity_q[l] <= line_evict_activity_s0[l];
      end
    end
  end

  // WRITE ELIGIBILITY
  // A full line that a waiting coherent piece targets is held back, because
  // writing it back and taking it again costs a whole ownership round trip.
  // It stays closable, so a read, idle expiry, low water or a waiting
  // non-coherent piece still sends it through CLOSING to its WriteBack and a
  // read never waits on the piece. The drain close waits for the piece.
  logic [NUM_LINES-1:0] owned_s0;
  logic [NUM_LINES-1:0] wb_ready_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      owned_s0[l] = (line_all_state_q[l] == LINE_OWNED);
      evict_alloc_full_s0[l] = owned_s0[l] && line_all_span_empty_s0[l]
          && line_all_written_full_s0[l];
      wb_ready_s0[l] = evict_alloc_full_s0[l] && !alloc_evict_hold_s0[l];
      evict_wrq_wb_want_s0[l] = wb_ready_s0[l]
          || ((line_all_state_q[l] == LINE_CLOSING) && line_all_span_empty_s0[l]);
      evict_wrq_nc_want_s0[l] = (line_all_state_q[l] == LINE_NC_WAIT)
          && !line_all_span_empty_s0[l] && trk_lb_line_ready_s0[l];
    end
  end

  // LOW WATER
  // Lines already closing or evicting count as free, so one shortage closes
  // only as many lines as it needs instead of one per cycle until the first
  // WriteBack answers.
  logic [  COUNT_W-1:0] spare_count_s0;
  logic                 low_water_s0;
  logic [NUM_LINES-1:0] low_water_pick_s0;
  logic [NUM_LINES-1:0] closable_s0;

  always_comb begin
    spare_count_s0 = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if ((line_all_state_q[l] == LINE_FREE) || (line_all_state_q[l] == LINE_CLOSING)
          || (line_all_state_q[l] == LINE_EVICTING)) begin
        spare_count_s0 = spare_count_s0 + 1'b1;
      end
    end
  end

  assign low_water_s0 = (spare_count_s0 < reg_lb_evict_cfg_q.low_water);
  assign closable_s0  = owned_s0 & ~wb_ready_s0;

  always_comb begin
    low_water_pick_s0 = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (closable_s0[l] && low_water_s0 && (low_water_pick_s0 == '0)) begin
        low_water_pick_s0[l] = 1'b1;
      end
    end
  end

  // CLOSE REQUESTS
  // A drain leaves a line open while a waiting coherent piece hits it. The
  // piece comes from a port that the drain waits for anyway, and it waits
  // only for the line's uncommitted bytes or a tracker entry, so the deferral
  // ends once it has merged. Closing first would cost a WriteBack and a
  // second ownership.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      evict_line_close_s0[l] = closable_s0[l] && (idle_hit_s0[l] || low_water_pick_s0[l]
          || alloc_evict_close_s0[l] || line_all_rd_close_q[l]
          || (reg_lb_close_windows_q[line_all_tag_q[l].window] && !alloc_evict_hold_s0[l]));
    end
  end

endmodule
