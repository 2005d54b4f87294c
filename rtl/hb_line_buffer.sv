// Line buffer: 32 lines with two-slot data storage and the allocation stage.
module hb_line_buffer
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PIECES AND PLACEMENT
    input  logic       [NUM_PORTS-1:0] ing_lb_piece_valid_q,
    input  piece_t     [NUM_PORTS-1:0] ing_lb_piece_q,
    output logic       [NUM_PORTS-1:0] lb_ing_piece_ready_s0,
    output place_t                     lb_ing_place_s0,
    output logic                       lb_trk_alloc_valid_s0,
    output trk_alloc_t                 lb_trk_alloc_s0,
    input  logic                       trk_lb_free_valid_q,
    input  logic       [TRK_IDX_W-1:0] trk_lb_free_idx_q,

    // DEVICE DATA WORDS
    input  logic      [NUM_PORTS-1:0] ing_lb_word_valid_q,
    input  dev_word_t [NUM_PORTS-1:0] ing_lb_word_q,
    output logic      [NUM_PORTS-1:0] lb_ing_word_ready_s0,

    // RETIRE
    // The valid bit and the line of a retire are read only by the bound checker.
    // verilator lint_off UNUSEDSIGNAL
    input logic [NUM_PORTS-1:0] trk_lb_retire_valid_s0,
    // verilator lint_on UNUSEDSIGNAL
    input retire_t [NUM_PORTS-1:0] trk_lb_retire_s0,
    input logic [NUM_PORTS-1:0][NUM_LINES-1:0] trk_lb_retire_lines_s0,

    // PER-LINE STATUS
    input  logic [NUM_LINES-1:0] trk_lb_line_head_s0,
    input  logic [NUM_LINES-1:0] trk_lb_line_ready_s0,
    input  logic [NUM_LINES-1:0] trk_lb_line_data_done_s0,
    input  logic [NUM_LINES-1:0] trk_lb_rack_hold_s0,
    output logic [NUM_LINES-1:0] lb_trk_commit_ok_q,
    output logic [NUM_LINES-1:0] lb_trk_line_err_q,
    output logic [NUM_LINES-1:0] lb_trk_owned_set_q,

    // LINE-LEVEL ACE TRAFFIC
    output logic                      lb_ace_own_valid_q,
    output own_req_t                  lb_ace_own_q,
    input  logic                      ace_lb_own_ready_s0,
    output logic                      lb_ace_wr_valid_s0,
    output wr_req_t                   lb_ace_wr_q,
    input  logic                      ace_lb_wr_ready_s0,
    input  logic                      ace_lb_fill_valid_q,
    input  fill_t                     ace_lb_fill_q,
    input  logic                      ace_lb_wr_resp_valid_q,
    input  wr_resp_t                  ace_lb_wr_resp_q,
    output logic     [ NUM_LINES-1:0] lb_ace_rack_ok_s0,
    input  logic                      ace_lb_ram_rd_valid_s0,
    input  ram_rd_t                   ace_lb_ram_rd_s0,
    output logic                      lb_ace_ram_rd_ready_s0,
    output logic                      lb_ace_ram_data_valid_s1,
    output logic     [ACE_DATA_W-1:0] lb_ace_ram_data_s1,

    // SNOOP RESPONDER
    output line_addr_vec_t                  lb_snp_line_addr_q,
    output logic           [ NUM_LINES-1:0] lb_snp_line_owned_s0,
    output logic           [ NUM_LINES-1:0] lb_snp_line_wb_issued_s0,
    output logic           [ NUM_LINES-1:0] lb_snp_line_dirty_s0,
    input  logic                            snp_lb_freeze_s0,
    input  logic                            snp_lb_take_valid_s1,
    input  snp_take_t                       snp_lb_take_s1,
    input  logic                            snp_lb_unlock_s0,
    input  logic                            snp_lb_ram_rd_valid_s0,
    input  ram_rd_t                         snp_lb_ram_rd_s0,
    output logic                            lb_snp_ram_rd_ready_s0,
    output logic                            lb_snp_ram_data_valid_s1,
    output logic           [ACE_DATA_W-1:0] lb_snp_ram_data_s1,

    // READ PATH
    output logic           [NUM_LINES-1:0] lb_rdp_line_held_s0,
    output line_addr_vec_t                 lb_rdp_line_addr_q,
    input  logic           [NUM_LINES-1:0] rdp_lb_line_close_s0,
    input  rd_line_t       [NUM_PORTS-1:0] rdp_lb_wait_q,

    // REGISTERS
    input  logic       [NUM_WINDOWS-1:0] reg_lb_close_windows_q,
    input  logic                         reg_all_drain_q,
    input  evict_cfg_t                   reg_lb_evict_cfg_q,
    output logic                         lb_reg_window_busy_s0,
    output err_event_t                   lb_reg_err_q,
    output err_count_t                   lb_reg_err_count_q
);

  // LINE STATE
  line_state_vec_t                 line_all_state_q;
  line_tag_vec_t                   line_all_tag_q;
  line_mask_vec_t                  line_all_sel_q;
  line_mask_vec_t                  line_all_span_q;
  line_mask_vec_t                  line_all_strb_q;
  logic            [NUM_LINES-1:0] line_all_dirty_q;
  own_op_e         [NUM_LINES-1:0] line_all_op_q;
  logic            [NUM_LINES-1:0] line_all_queued_q;
  logic            [NUM_LINES-1:0] line_all_span_empty_s0;
  logic            [NUM_LINES-1:0] line_all_written_full_s0;
  logic            [NUM_LINES-1:0] line_evict_activity_s0;
  logic            [NUM_LINES-1:0] line_ownq_want_s0;
  logic                            line_ownq_head_emptying_s0;
  logic            [NUM_LINES-1:0] line_all_wr_taken_q;
  logic            [NUM_LINES-1:0] line_snoop_steal_s0;
  logic                            line_wr_cancel_s0;
  logic            [NUM_LINES-1:0] line_all_rd_close_q;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      lb_snp_line_addr_q[l]  = line_all_tag_q[l].line_addr;
      lb_rdp_line_addr_q[l]  = line_all_tag_q[l].line_addr;
      lb_rdp_line_held_s0[l] = (line_all_state_q[l] != LINE_FREE);
    end
  end

  // ALLOCATION
  logic         [NUM_LINES-1:0] alloc_evict_close_s0;
  logic         [NUM_LINES-1:0] alloc_evict_hold_s0;
  logic                         alloc_line_place_valid_s0;
  place_event_t                 alloc_line_place_s0;
  logic         [NUM_LINES-1:0] evict_alloc_full_s0;

  hb_lb_alloc u_alloc (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ing_lb_piece_valid_q     (ing_lb_piece_valid_q),
      .ing_lb_piece_q           (ing_lb_piece_q),
      .lb_ing_piece_ready_s0    (lb_ing_piece_ready_s0),
      .lb_ing_place_s0          (lb_ing_place_s0),
      .trk_lb_free_valid_q      (trk_lb_free_valid_q),
      .trk_lb_free_idx_q        (trk_lb_free_idx_q),
      .lb_trk_alloc_valid_s0    (lb_trk_alloc_valid_s0),
      .lb_trk_alloc_s0          (lb_trk_alloc_s0),
      .line_all_state_q         (line_all_state_q),
      .line_all_tag_q           (line_all_tag_q),
      .line_all_span_q          (line_all_span_q),
      .evict_alloc_full_s0      (evict_alloc_full_s0),
      .line_all_rd_close_q      (line_all_rd_close_q),
      .rdp_lb_wait_q            (rdp_lb_wait_q),
      .alloc_line_place_valid_s0(alloc_line_place_valid_s0),
      .alloc_line_place_s0      (alloc_line_place_s0),
      .alloc_evict_close_s0     (alloc_evict_close_s0),
      .alloc_evict_hold_s0      (alloc_evict_hold_s0)
  );

  // LINE DATA
  hb_lb_ram_arb u_ram_arb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .line_all_sel_q          (line_all_sel_q),
      .ace_lb_fill_valid_q     (ace_lb_fill_valid_q),
      .ace_lb_fill_q           (ace_lb_fill_q),
      .ing_lb_word_valid_q     (ing_lb_word_valid_q),
      .ing_lb_word_q           (ing_lb_word_q),
      .lb_ing_word_ready_s0    (lb_ing_word_ready_s0),
      .snp_lb_ram_rd_valid_s0  (snp_lb_ram_rd_valid_s0),
      .snp_lb_ram_rd_s0        (snp_lb_ram_rd_s0),
      .lb_snp_ram_rd_ready_s0  (lb_snp_ram_rd_ready_s0),
      .lb_snp_ram_data_valid_s1(lb_snp_ram_data_valid_s1),
      .lb_snp_ram_data_s1      (lb_snp_ram_data_s1),
      .ace_lb_ram_rd_valid_s0  (ace_lb_ram_rd_valid_s0),
      .ace_lb_ram_rd_s0        (ace_lb_ram_rd_s0),
      .lb_ace_ram_rd_ready_s0  (lb_ace_ram_rd_ready_s0),
      .lb_ace_ram_data_valid_s1(lb_ace_ram_data_valid_s1),
      .lb_ace_ram_data_s1      (lb_ace_ram_data_s1)
  );

  // EVICTION POLICY
  logic [NUM_LINES-1:0] evict_line_close_s0;
  logic [NUM_LINES-1:0] evict_wrq_wb_want_s0;
  logic [NUM_LINES-1:0] evict_wrq_nc_want_s0;

  hb_lb_evict u_evict (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .line_all_state_q        (line_all_state_q),
      .line_all_tag_q          (line_all_tag_q),
      .line_all_span_empty_s0  (line_all_span_empty_s0),
      .line_all_written_full_s0(line_all_written_full_s0),
      .line_evict_activity_s0  (line_evict_activity_s0),
      .alloc_evict_close_s0    (alloc_evict_close_s0),
      .alloc_evict_hold_s0     (alloc_evict_hold_s0),
      .line_all_rd_close_q     (line_all_rd_close_q),
      .trk_lb_line_ready_s0    (trk_lb_line_ready_s0),
      .reg_lb_close_windows_q  (reg_lb_close_windows_q),
      .reg_lb_evict_cfg_q      (reg_lb_evict_cfg_q),
      .evict_alloc_full_s0     (evict_alloc_full_s0),
      .evict_line_close_s0     (evict_line_close_s0),
      .evict_wrq_wb_want_s0    (evict_wrq_wb_want_s0),
      .evict_wrq_nc_want_s0    (evict_wrq_nc_want_s0)
  );

  // OWNERSHIP REQUEST QUEUE
  logic     [ NUM_LINES-1:0] ownq_line_push_s0;
  logic     [LINE_IDX_W-1:0] ownq_head_line_s0;
  logic                      ownq_head_live_s0;
  own_req_t                  ownq_head_req_s0;
  logic     [ NUM_LINES-1:0] ownq_out_line_onehot_q;

  // A line freed while queued leaves a stale entry, which is skipped. A line
  // whose last piece retires this cycle may be freed at this edge, so its
  // request waits a cycle instead of racing the release.
  assign ownq_head_live_s0 = (line_all_state_q[ownq_head_line_s0] == LINE_REQUEST)
      && line_all_queued_q[ownq_head_line_s0]
      && !(lb_ace_own_valid_q && (lb_ace_own_q.line == ownq_head_line_s0));
  assign ownq_head_req_s0.line = ownq_head_line_s0;
  assign ownq_head_req_s0.line_addr = line_all_tag_q[ownq_head_line_s0].line_addr;
  assign ownq_head_req_s0.op = line_all_op_q[ownq_head_line_s0];

  hb_lb_queue #(
      .PAYLOAD_W($bits(own_req_t))
  ) u_own_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .want_s0          (line_ownq_want_s0),
      .push_s0          (ownq_line_push_s0),
      .first_s0         (1'b0),
      .head_line_s0     (ownq_head_line_s0),
      .head_live_s0     (ownq_head_live_s0),
      .head_hold_s0     (line_ownq_head_emptying_s0),
      .head_payload_s0  (ownq_head_req_s0),
      .out_valid_q      (lb_ace_own_valid_q),
      .out_ready_s0     (ace_lb_own_ready_s0),
      .out_cancel_s0    (1'b0),
      .out_payload_q    (lb_ace_own_q),
      .out_line_onehot_q(ownq_out_line_onehot_q)
  );

  // WRITE REQUEST QUEUE
  logic    [ NUM_LINES-1:0] wrq_line_push_s0;
  logic                     wrq_out_valid_q;
  logic                     wrq_out_ready_s0;
  logic                     snoop_freeze_q;
  logic    [LINE_IDX_W-1:0] wrq_head_line_s0;
  logic                     wrq_head_live_s0;
  wr_req_t                  wrq_head_req_s0;
  logic    [ NUM_LINES-1:0] wrq_out_line_onehot_q;

  // A snoop can cancel a queued WriteBack, which leaves a stale entry. An
  // entry is live while its line writes and has no request taken or waiting.
  // A head whose line a snoop steals in this cycle is dropped as stale, since
  // loading it would put out a request for a line that is no longer held.
  assign wrq_head_live_s0 = ((line_all_state_q[wrq_head_line_s0] == LINE_EVICTING)
      || (line_all_state_q[wrq_head_line_s0] == LINE_NC_WRITING))
      && !line_all_wr_taken_q[wrq_head_line_s0]
      && !(wrq_out_valid_q && (lb_ace_wr_q.line == wrq_head_line_s0))
      && !line_snoop_steal_s0[wrq_head_line_s0];

  // WriteNoSnoop lines form their own class, which goes first during a
  // drain so that a chain of non-coherent round trips does not queue behind
  // the WriteBacks of closed lines. A request already in the output register
  // is not overtaken, and W follows AW order in the engine.
  logic [WR_CLASS_COUNT-1:0][NUM_LINES-1:0] wrq_want_s0;
  logic [WR_CLASS_COUNT-1:0]                wrq_first_s0;

  assign wrq_want_s0[WR_CLASS_WB] = evict_wrq_wb_want_s0 & ~line_snoop_steal_s0;
  assign wrq_want_s0[WR_CLASS_NC] = evict_wrq_nc_want_s0;

  always_comb begin
    wrq_first_s0              = '0;
    wrq_first_s0[WR_CLASS_NC] = reg_all_drain_q;
  end

  always_comb begin
    wrq_head_req_s0.line = wrq_head_line_s0;
    wrq_head_req_s0.line_addr = line_all_tag_q[wrq_head_line_s0].line_addr;
    if (line_all_state_q[wrq_head_line_s0] == LINE_NC_WRITING) begin
      wrq_head_req_s0.op   = WR_WRITE_NO_SNOOP;
      wrq_head_req_s0.strb = line_all_strb_q[wrq_head_line_s0];
    end else if (line_all_dirty_q[wrq_head_line_s0]) begin
      wrq_head_req_s0.op   = WR_WRITE_BACK;
      wrq_head_req_s0.strb = '1;
    end else begin
      wrq_head_req_s0.op   = WR_EVICT;
      wrq_head_req_s0.strb = '0;
    end
  end

  // SNOOP FREEZE
  // In the cycle after an AC handshake the snoop looks up the line state it
  // captured at the handshake, so no write request may leave for the engine
  // then. A line seen as owned must not have its WriteBack taken before the
  // take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_freeze_q <= 1'b0;
    end else if (snp_lb_freeze_s0 || snoop_freeze_q) begin
      snoop_freeze_q <= snp_lb_freeze_s0;
    end
  end

  assign lb_ace_wr_valid_s0 = wrq_out_valid_q && !snoop_freeze_q;
  assign wrq_out_ready_s0   = ace_lb_wr_ready_s0 && !snoop_freeze_q;

  hb_lb_queue #(
      .PAYLOAD_W  ($bits(wr_req_t)),
      .NUM_CLASSES(WR_CLASS_COUNT)
  ) u_wr_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .want_s0          (wrq_want_s0),
      .push_s0          (wrq_line_push_s0),
      .first_s0         (wrq_first_s0),
      .head_line_s0     (wrq_head_line_s0),
      .head_live_s0     (wrq_head_live_s0),
      .head_hold_s0     (1'b0),
      .head_payload_s0  (wrq_head_req_s0),
      .out_valid_q      (wrq_out_valid_q),
      .out_ready_s0     (wrq_out_ready_s0),
      .out_cancel_s0    (line_wr_cancel_s0),
      .out_payload_q    (lb_ace_wr_q),
      .out_line_onehot_q(wrq_out_line_onehot_q)
  );

  // LINE STATE MACHINES
  hb_lb_state u_state (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .alloc_line_place_valid_s0 (alloc_line_place_valid_s0),
      .alloc_line_place_s0       (alloc_line_place_s0),
      .ing_lb_word_valid_q       (ing_lb_word_valid_q),
      .ing_lb_word_q             (ing_lb_word_q),
      .lb_ing_word_ready_s0      (lb_ing_word_ready_s0),
      .trk_lb_retire_s0          (trk_lb_retire_s0),
      .trk_lb_retire_lines_s0    (trk_lb_retire_lines_s0),
      .trk_lb_line_head_s0       (trk_lb_line_head_s0),
      .trk_lb_line_ready_s0      (trk_lb_line_ready_s0),
      .trk_lb_line_data_done_s0  (trk_lb_line_data_done_s0),
      .trk_lb_rack_hold_s0       (trk_lb_rack_hold_s0),
      .ace_lb_fill_valid_q       (ace_lb_fill_valid_q),
      .ace_lb_fill_q             (ace_lb_fill_q),
      .ace_lb_wr_resp_valid_q    (ace_lb_wr_resp_valid_q),
      .ace_lb_wr_resp_q          (ace_lb_wr_resp_q),
      .lb_ace_own_valid_q        (lb_ace_own_valid_q),
      .ownq_out_line_onehot_q    (ownq_out_line_onehot_q),
      .ace_lb_own_ready_s0       (ace_lb_own_ready_s0),
      .wrq_out_valid_q           (wrq_out_valid_q),
      .wrq_out_line_onehot_q     (wrq_out_line_onehot_q),
      .wrq_out_ready_s0          (wrq_out_ready_s0),
      .snp_lb_freeze_s0          (snp_lb_freeze_s0),
      .snp_lb_take_valid_s1      (snp_lb_take_valid_s1),
      .snp_lb_take_s1            (snp_lb_take_s1),
      .snp_lb_unlock_s0          (snp_lb_unlock_s0),
      .ownq_line_push_s0         (ownq_line_push_s0),
      .wrq_line_push_s0          (wrq_line_push_s0),
      .evict_line_close_s0       (evict_line_close_s0),
      .rdp_lb_line_close_s0      (rdp_lb_line_close_s0),
      .reg_lb_close_windows_q    (reg_lb_close_windows_q),
      .line_all_state_q          (line_all_state_q),
      .line_all_tag_q            (line_all_tag_q),
      .line_all_sel_q            (line_all_sel_q),
      .line_all_span_q           (line_all_span_q),
      .line_all_strb_q           (line_all_strb_q),
      .line_all_dirty_q          (line_all_dirty_q),
      .line_all_op_q             (line_all_op_q),
      .line_all_queued_q         (line_all_queued_q),
      .line_all_span_empty_s0    (line_all_span_empty_s0),
      .line_all_written_full_s0  (line_all_written_full_s0),
      .line_evict_activity_s0    (line_evict_activity_s0),
      .line_ownq_want_s0         (line_ownq_want_s0),
      .ownq_head_line_s0         (ownq_head_line_s0),
      .line_ownq_head_emptying_s0(line_ownq_head_emptying_s0),
      .line_all_wr_taken_q       (line_all_wr_taken_q),
      .line_all_rd_close_q       (line_all_rd_close_q),
      .line_snoop_steal_s0       (line_snoop_steal_s0),
      .line_wr_cancel_s0         (line_wr_cancel_s0),
      .lb_trk_commit_ok_q        (lb_trk_commit_ok_q),
      .lb_trk_line_err_q         (lb_trk_line_err_q),
      .lb_trk_owned_set_q        (lb_trk_owned_set_q),
      .lb_ace_rack_ok_s0         (lb_ace_rack_ok_s0),
      .lb_snp_line_owned_s0      (lb_snp_line_owned_s0),
      .lb_snp_line_wb_issued_s0  (lb_snp_line_wb_issued_s0),
      .lb_snp_line_dirty_s0      (lb_snp_line_dirty_s0),
      .lb_reg_window_busy_s0     (lb_reg_window_busy_s0),
      .lb_reg_err_q              (lb_reg_err_q),
      .lb_reg_err_count_q        (lb_reg_err_count_q)
  );

endmodule
