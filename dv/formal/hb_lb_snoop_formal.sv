// Formal harness of line ownership across the line buffer, snoop responder and tracker.
module hb_lb_snoop_formal
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic       [  NUM_PORTS-1:0] ing_lb_piece_valid_q,
    input piece_t     [  NUM_PORTS-1:0] ing_lb_piece_q,
    input logic       [  NUM_PORTS-1:0] ing_lb_word_valid_q,
    input dev_word_t  [  NUM_PORTS-1:0] ing_lb_word_q,
    input logic       [  NUM_PORTS-1:0] reg_trk_drop_clear_q,
    input logic                         ace_lb_own_ready_s0,
    input logic                         ace_lb_wr_ready_s0,
    input logic                         ace_lb_fill_valid_q,
    input fill_t                        ace_lb_fill_q,
    input logic                         ace_lb_wr_resp_valid_q,
    input logic       [ LINE_IDX_W-1:0] wr_resp_line,            // line of the write response
    input logic                         wr_resp_err,
    input logic       [  NUM_LINES-1:0] rdp_lb_line_close_s0,
    input rd_line_t   [  NUM_PORTS-1:0] rdp_lb_wait_q,
    input logic       [NUM_WINDOWS-1:0] reg_lb_close_windows_q,
    input logic                         reg_all_drain_q,
    input evict_cfg_t                   reg_lb_evict_cfg_q,
    input logic                         ace_acvalid,
    input logic       [     ADDR_W-1:0] ace_acaddr,
    input logic       [            3:0] ace_acsnoop,
    input logic                         ace_crready,
    input logic                         ace_cdready
);

  localparam int unsigned CR_BOUND = 4;  // cycles from the AC handshake to CRVALID
  localparam int unsigned AGE_W = 3;
  localparam int unsigned WORD_BYTES = ACE_STRB_W;

  typedef struct packed {
    logic                  live;
    logic [PORT_IDX_W-1:0] port;
    logic [LINE_IDX_W-1:0] line;
    logic [WORD_IDX_W-1:0] next_word;
    logic [WORD_IDX_W-1:0] last_word;
    logic [LINE_BYTES-1:0] span;
    logic                  done;
  } entry_t;

  // LINE BUFFER OUTPUTS
  logic [NUM_PORTS-1:0] lb_ing_piece_ready_s0;
  place_t lb_ing_place_s0;
  logic lb_trk_alloc_valid_s0;
  trk_alloc_t lb_trk_alloc_s0;
  logic [NUM_PORTS-1:0] lb_ing_word_ready_s0;
  logic [NUM_LINES-1:0] lb_trk_commit_ok_q;
  logic [NUM_LINES-1:0] lb_trk_line_err_q;
  logic [NUM_LINES-1:0] lb_trk_owned_set_q;
  logic lb_ace_own_valid_q;
  own_req_t lb_ace_own_q;
  logic lb_ace_wr_valid_s0;
  wr_req_t lb_ace_wr_q;
  logic [NUM_LINES-1:0] lb_ace_rack_ok_s0;
  logic lb_ace_ram_rd_ready_s0;
  logic lb_ace_ram_data_valid_s1;
  logic [ACE_DATA_W-1:0] lb_ace_ram_data_s1;
  line_addr_vec_t lb_snp_line_addr_q;
  logic [NUM_LINES-1:0] lb_snp_line_owned_s0;
  logic [NUM_LINES-1:0] lb_snp_line_wb_issued_s0;
  logic [NUM_LINES-1:0] lb_snp_line_dirty_s0;
  logic lb_snp_ram_rd_ready_s0;
  logic lb_snp_ram_data_valid_s1;
  logic [ACE_DATA_W-1:0] lb_snp_ram_data_s1;
  logic [NUM_LINES-1:0] lb_rdp_line_held_s0;
  line_addr_vec_t lb_rdp_line_addr_q;
  logic lb_reg_window_busy_s0;
  err_event_t lb_reg_err_q;
  err_count_t lb_reg_err_count_q;

  // TRACKER OUTPUTS
  logic trk_lb_free_valid_q;
  logic [TRK_IDX_W-1:0] trk_lb_free_idx_q;
  logic [NUM_PORTS-1:0] trk_lb_retire_valid_s0;
  retire_t [NUM_PORTS-1:0] trk_lb_retire_s0;
  logic [NUM_LINES-1:0] trk_lb_retire_lines_s0;
  logic [NUM_PORTS-1:0] trk_ing_retire_valid_s0;
  piece_retire_t [NUM_PORTS-1:0] trk_ing_retire_s0;
  logic [NUM_LINES-1:0] trk_lb_line_head_s0;
  logic [NUM_LINES-1:0] trk_lb_line_ready_s0;
  logic [NUM_LINES-1:0] trk_lb_line_data_done_s0;
  logic [NUM_LINES-1:0] trk_lb_rack_hold_s0;
  logic [NUM_PORTS-1:0] trk_reg_port_busy_s0;
  logic [NUM_PORTS-1:0] trk_reg_drop_sticky_q;
  err_event_t trk_reg_err_q;

  // SNOOP OUTPUTS
  logic ace_acready;
  logic ace_crvalid;
  logic [4:0] ace_crresp;
  logic ace_cdvalid;
  logic [ACE_DATA_W-1:0] ace_cddata;
  logic ace_cdlast;
  logic snp_lb_freeze_s0;
  logic snp_lb_take_valid_s1;
  snp_take_t snp_lb_take_s1;
  logic snp_lb_unlock_s0;
  logic snp_lb_ram_rd_valid_s0;
  ram_rd_t snp_lb_ram_rd_s0;
  err_event_t snp_reg_err_q;
  wr_resp_t ace_lb_wr_resp_q;

  assign ace_lb_wr_resp_q.line_onehot = NUM_LINES'(1) << wr_resp_line;
  assign ace_lb_wr_resp_q.err_onehot  = wr_resp_err ? ace_lb_wr_resp_q.line_onehot : '0;

  // ENVIRONMENT STATE
  logic init_q = 1'b1;
  logic [NUM_PORTS-1:0] piece_held_q;
  piece_t [NUM_PORTS-1:0] piece_prev_q;
  logic ac_held_q;
  logic [ADDR_W-1:0] ac_addr_q;
  logic [3:0] ac_snoop_q;
  entry_t [NUM_TRK-1:0] entry_q;
  logic [NUM_LINES-1:0] own_active_q;  // ownership request awaiting its fill
  own_op_e [NUM_LINES-1:0] own_op_q;
  logic [NUM_LINES-1:0][WORD_IDX_W-1:0] own_beat_q;
  logic [NUM_LINES-1:0] wr_active_q;  // write request awaiting its response

  // OWNERSHIP SHADOW
  logic [NUM_LINES-1:0] granted_q;  // fill done without error, not since taken
  logic [NUM_LINES-1:0] taken_q;  // invalidated by a snoop, no fill since
  logic [NUM_LINES-1:0] refilled_q;  // filled again after a snoop took it
  logic [NUM_LINES-1:0][LINE_ADDR_W-1:0] grant_addr_q;
  logic [NUM_LINES-1:0][LINE_ADDR_W-1:0] req_addr_q;
  logic waiting_q;
  logic [AGE_W-1:0] age_q;

  // EVENTS
  logic [NUM_PORTS-1:0] word_fire_s0;
  logic own_fire_s0;
  logic wr_fire_s0;
  logic wr_line_op_s0;  // WriteBack or Evict
  logic fill_ok_last_s0;
  logic steal_s0;
  logic ac_fire_s0;
  logic refill_s0;  // ownership fill of a line that a snoop took

  // VIOLATIONS
  logic alias_bad_s0;
  logic grant_bad_s0;
  logic taken_bad_s0;
  logic late_bad_s0;
  logic alias_bad_q;
  logic grant_bad_q;
  logic taken_bad_q;
  logic late_bad_q;

  // STRENGTHENING INVARIANTS
  logic [NUM_LINES-1:0] line_owns_s0;  // OWNED, CLOSING, or EVICTING with no write taken
  logic state_bad_s0;
  logic class_bad_s0;
  logic own_open_bad_s0;
  logic own_out_bad_s0;
  logic wr_open_bad_s0;
  logic wr_out_bad_s0;
  logic grant_match_bad_s0;
  logic capture_bad_s0;
  logic wait_bad_s0;
  logic copy_bad_s0;

  hb_line_buffer u_lb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ing_lb_piece_valid_q    (ing_lb_piece_valid_q),
      .ing_lb_piece_q          (ing_lb_piece_q),
      .lb_ing_piece_ready_s0   (lb_ing_piece_ready_s0),
      .lb_ing_place_s0         (lb_ing_place_s0),
      .lb_trk_alloc_valid_s0   (lb_trk_alloc_valid_s0),
      .lb_trk_alloc_s0         (lb_trk_alloc_s0),
      .trk_lb_free_valid_q     (trk_lb_free_valid_q),
      .trk_lb_free_idx_q       (trk_lb_free_idx_q),
      .ing_lb_word_valid_q     (ing_lb_word_valid_q),
      .ing_lb_word_q           (ing_lb_word_q),
      .lb_ing_word_ready_s0    (lb_ing_word_ready_s0),
      .trk_lb_retire_valid_s0  (trk_lb_retire_valid_s0),
      .trk_lb_retire_s0        (trk_lb_retire_s0),
      .trk_lb_retire_lines_s0  (trk_lb_retire_lines_s0),
      .trk_lb_line_head_s0     (trk_lb_line_head_s0),
      .trk_lb_line_ready_s0    (trk_lb_line_ready_s0),
      .trk_lb_line_data_done_s0(trk_lb_line_data_done_s0),
      .trk_lb_rack_hold_s0     (trk_lb_rack_hold_s0),
      .lb_trk_commit_ok_q      (lb_trk_commit_ok_q),
      .lb_trk_line_err_q       (lb_trk_line_err_q),
      .lb_trk_owned_set_q      (lb_trk_owned_set_q),
      .lb_ace_own_valid_q      (lb_ace_own_valid_q),
      .lb_ace_own_q            (lb_ace_own_q),
      .ace_lb_own_ready_s0     (ace_lb_own_ready_s0),
      .lb_ace_wr_valid_s0      (lb_ace_wr_valid_s0),
      .lb_ace_wr_q             (lb_ace_wr_q),
      .ace_lb_wr_ready_s0      (ace_lb_wr_ready_s0),
      .ace_lb_fill_valid_q     (ace_lb_fill_valid_q),
      .ace_lb_fill_q           (ace_lb_fill_q),
      .ace_lb_wr_resp_valid_q  (ace_lb_wr_resp_valid_q),
      .ace_lb_wr_resp_q        (ace_lb_wr_resp_q),
      .lb_ace_rack_ok_s0       (lb_ace_rack_ok_s0),
      .ace_lb_ram_rd_valid_s0  (1'b0),
      .ace_lb_ram_rd_s0        ('0),
      .lb_ace_ram_rd_ready_s0  (lb_ace_ram_rd_ready_s0),
      .lb_ace_ram_data_valid_s1(lb_ace_ram_data_valid_s1),
      .lb_ace_ram_data_s1      (lb_ace_ram_data_s1),
      .lb_snp_line_addr_q      (lb_snp_line_addr_q),
      .lb_snp_line_owned_s0    (lb_snp_line_owned_s0),
      .lb_snp_line_wb_issued_s0(lb_snp_line_wb_issued_s0),
      .lb_snp_line_dirty_s0    (lb_snp_line_dirty_s0),
      .snp_lb_freeze_s0        (snp_lb_freeze_s0),
      .snp_lb_take_valid_s1    (snp_lb_take_valid_s1),
      .snp_lb_take_s1          (snp_lb_take_s1),
      .snp_lb_unlock_s0        (snp_lb_unlock_s0),
      .snp_lb_ram_rd_valid_s0  (snp_lb_ram_rd_valid_s0),
      .snp_lb_ram_rd_s0        (snp_lb_ram_rd_s0),
      .lb_snp_ram_rd_ready_s0  (lb_snp_ram_rd_ready_s0),
      .lb_snp_ram_data_valid_s1(lb_snp_ram_data_valid_s1),
      .lb_snp_ram_data_s1      (lb_snp_ram_data_s1),
      .lb_rdp_line_held_s0     (lb_rdp_line_held_s0),
      .lb_rdp_line_addr_q      (lb_rdp_line_addr_q),
      .rdp_lb_line_close_s0    (rdp_lb_line_close_s0),
      .rdp_lb_wait_q           (rdp_lb_wait_q),
      .reg_lb_close_windows_q  (reg_lb_close_windows_q),
      .reg_all_drain_q         (reg_all_drain_q),
      .reg_lb_evict_cfg_q      (reg_lb_evict_cfg_q),
      .lb_reg_window_busy_s0   (lb_reg_window_busy_s0),
      .lb_reg_err_q            (lb_reg_err_q),
      .lb_reg_err_count_q      (lb_reg_err_count_q)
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
      .trk_lb_retire_lines_s0  (trk_lb_retire_lines_s0),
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

  hb_snoop u_snp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ace_acvalid             (ace_acvalid),
      .ace_acready             (ace_acready),
      .ace_acaddr              (ace_acaddr),
      .ace_acsnoop             (ace_acsnoop),
      .ace_crvalid             (ace_crvalid),
      .ace_crready             (ace_crready),
      .ace_crresp              (ace_crresp),
      .ace_cdvalid             (ace_cdvalid),
      .ace_cdready             (ace_cdready),
      .ace_cddata              (ace_cddata),
      .ace_cdlast              (ace_cdlast),
      .lb_snp_line_addr_q      (lb_snp_line_addr_q),
      .lb_snp_line_owned_s0    (lb_snp_line_owned_s0),
      .lb_snp_line_wb_issued_s0(lb_snp_line_wb_issued_s0),
      .lb_snp_line_dirty_s0    (lb_snp_line_dirty_s0),
      .snp_lb_freeze_s0        (snp_lb_freeze_s0),
      .snp_lb_take_valid_s1    (snp_lb_take_valid_s1),
      .snp_lb_take_s1          (snp_lb_take_s1),
      .snp_lb_unlock_s0        (snp_lb_unlock_s0),
      .snp_lb_ram_rd_valid_s0  (snp_lb_ram_rd_valid_s0),
      .snp_lb_ram_rd_s0        (snp_lb_ram_rd_s0),
      .lb_snp_ram_rd_ready_s0  (lb_snp_ram_rd_ready_s0),
      .lb_snp_ram_data_valid_s1(lb_snp_ram_data_valid_s1),
      .lb_snp_ram_data_s1      (lb_snp_ram_data_s1),
      .snp_reg_err_q           (snp_reg_err_q)
  );

  // EVENTS
  assign word_fire_s0 = ing_lb_word_valid_q & lb_ing_word_ready_s0;
  assign own_fire_s0 = lb_ace_own_valid_q && ace_lb_own_ready_s0;
  assign wr_fire_s0 = lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0;
  assign wr_line_op_s0 = (lb_ace_wr_q.op == WR_WRITE_BACK) || (lb_ace_wr_q.op == WR_EVICT);
  assign fill_ok_last_s0 = ace_lb_fill_valid_q && ace_lb_fill_q.last
      && (ace_lb_fill_q.err_onehot == '0);
  assign steal_s0 = snp_lb_take_valid_s1 && snp_lb_take_s1.invalidate;
  assign ac_fire_s0 = ace_acvalid && ace_acready;
  assign refill_s0 = fill_ok_last_s0 && taken_q[ace_lb_fill_q.line];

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

  // pieces held stable until placed
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_piece
    always_comb begin
      if (rst_n && piece_held_q[p]) begin
        assume (ing_lb_piece_valid_q[p]);
        assume (ing_lb_piece_q[p] == piece_prev_q[p]);
      end
      if (ing_lb_piece_valid_q[p]) assume (ing_lb_piece_q[p].byte_lo <= ing_lb_piece_q[p].byte_hi);
    end
  end

  // words follow their placed piece in address order
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_word
    always_comb begin
      if (ing_lb_word_valid_q[p]) begin
        assume (entry_q[ing_lb_word_q[p].trk].live);
        assume (!entry_q[ing_lb_word_q[p].trk].done);
        assume (entry_q[ing_lb_word_q[p].trk].port == PORT_IDX_W'(p));
        assume (ing_lb_word_q[p].line == entry_q[ing_lb_word_q[p].trk].line);
        assume (ing_lb_word_q[p].line_onehot == (NUM_LINES'(1) << ing_lb_word_q[p].line));
        assume (ing_lb_word_q[p].word_onehot == (WORDS_PER_LINE'(1) << ing_lb_word_q[p].word));
        assume (ing_lb_word_q[p].word == entry_q[ing_lb_word_q[p].trk].next_word);
        assume (ing_lb_word_q[p].piece_end
            == (ing_lb_word_q[p].word == entry_q[ing_lb_word_q[p].trk].last_word));
        assume ((ing_lb_word_q[p].strb & ~entry_q[ing_lb_word_q[p].trk].span[
            ing_lb_word_q[p].word*WORD_BYTES+:WORD_BYTES]) == '0);
      end
    end
  end

  // one word per tracker entry per cycle
  always_comb begin
    if (&ing_lb_word_valid_q) assume (ing_lb_word_q[0].trk != ing_lb_word_q[1].trk);
  end

  // fill beats only for an issued request, last on the fourth beat or the only MakeUnique beat
  always_comb begin
    if (ace_lb_fill_valid_q) begin
      assume (own_active_q[ace_lb_fill_q.line]);
      assume (ace_lb_fill_q.line_onehot == (NUM_LINES'(1) << ace_lb_fill_q.line));
      assume ((ace_lb_fill_q.err_onehot == '0)
          || (ace_lb_fill_q.err_onehot == ace_lb_fill_q.line_onehot));
      assume (ace_lb_fill_q.word == own_beat_q[ace_lb_fill_q.line]);
      assume (ace_lb_fill_q.has_data == (own_op_q[ace_lb_fill_q.line] == OWN_READ_UNIQUE));
      assume (ace_lb_fill_q.last == ((own_op_q[ace_lb_fill_q.line] == OWN_MAKE_UNIQUE)
          || (own_beat_q[ace_lb_fill_q.line] == WORD_IDX_W'(WORDS_PER_LINE - 1))));
    end
  end

  // write responses only for an issued write
  always_comb begin
    if (ace_lb_wr_resp_valid_q) assume (wr_active_q[wr_resp_line]);
  end

  // AC held stable until accepted
  always_comb begin
    if (rst_n && ac_held_q) begin
      assume (ace_acvalid);
      assume (ace_acaddr == ac_addr_q);
      assume (ace_acsnoop == ac_snoop_q);
    end
  end

  // ENVIRONMENT FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_held_q <= '0;
      piece_prev_q <= '0;
      ac_held_q    <= 1'b0;
      ac_addr_q    <= '0;
      ac_snoop_q   <= '0;
      entry_q      <= '0;
      own_active_q <= '0;
      own_op_q     <= '0;
      own_beat_q   <= '0;
      wr_active_q  <= '0;
    end else begin
      piece_held_q <= ing_lb_piece_valid_q & ~lb_ing_piece_ready_s0;
      piece_prev_q <= ing_lb_piece_q;
      ac_held_q    <= ace_acvalid && !ace_acready;
      ac_addr_q    <= ace_acaddr;
      ac_snoop_q   <= ace_acsnoop;

      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (word_fire_s0[p]) begin
          entry_q[ing_lb_word_q[p].trk].next_word <= ing_lb_word_q[p].word + 1'b1;
          if (ing_lb_word_q[p].piece_end) entry_q[ing_lb_word_q[p].trk].done <= 1'b1;
        end
        if (trk_lb_retire_valid_s0[p]) entry_q[trk_lb_retire_s0[p].trk].live <= 1'b0;
      end
      if (lb_trk_alloc_valid_s0) begin
        entry_q[lb_trk_alloc_s0.trk].live <= 1'b1;
        entry_q[lb_trk_alloc_s0.trk].port <= lb_trk_alloc_s0.port;
        entry_q[lb_trk_alloc_s0.trk].line <= lb_trk_alloc_s0.line;
        entry_q[lb_trk_alloc_s0.trk].next_word <= lb_trk_alloc_s0.piece.byte_lo[LINE_OFS_W-1-:WORD_IDX_W];
        entry_q[lb_trk_alloc_s0.trk].last_word <= lb_trk_alloc_s0.piece.byte_hi[LINE_OFS_W-1-:WORD_IDX_W];
        entry_q[lb_trk_alloc_s0.trk].span <= span_mask(
            lb_trk_alloc_s0.piece.byte_lo, lb_trk_alloc_s0.piece.byte_hi
        );
        entry_q[lb_trk_alloc_s0.trk].done <= 1'b0;
      end

      if (ace_lb_fill_valid_q) begin
        own_beat_q[ace_lb_fill_q.line] <= own_beat_q[ace_lb_fill_q.line] + 1'b1;
        if (ace_lb_fill_q.last) own_active_q[ace_lb_fill_q.line] <= 1'b0;
      end
      if (own_fire_s0) begin
        own_active_q[lb_ace_own_q.line] <= 1'b1;
        own_op_q[lb_ace_own_q.line]     <= lb_ace_own_q.op;
        own_beat_q[lb_ace_own_q.line]   <= '0;
      end
      if (ace_lb_wr_resp_valid_q) wr_active_q[wr_resp_line] <= 1'b0;
      if (wr_fire_s0) wr_active_q[lb_ace_wr_q.line] <= 1'b1;
    end
  end

  // OWNERSHIP SHADOW FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q    <= '0;
      taken_q      <= '0;
      refilled_q   <= '0;
      grant_addr_q <= '0;
      req_addr_q   <= '0;
      waiting_q    <= 1'b0;
      age_q        <= '0;
    end else begin
      if (own_fire_s0) req_addr_q[lb_ace_own_q.line] <= lb_ace_own_q.line_addr;
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        if (fill_ok_last_s0 && (ace_lb_fill_q.line == LINE_IDX_W'(l))) begin
          granted_q[l]    <= 1'b1;
          taken_q[l]      <= 1'b0;
          refilled_q[l]   <= taken_q[l];
          grant_addr_q[l] <= req_addr_q[l];
        end else if (steal_s0 && snp_lb_take_s1.line_onehot[l]) begin
          granted_q[l]  <= 1'b0;
          taken_q[l]    <= 1'b1;
          refilled_q[l] <= 1'b0;
        end else if (wr_fire_s0 && (lb_ace_wr_q.line == LINE_IDX_W'(l))) begin
          granted_q[l] <= 1'b0;
        end else if (own_fire_s0 && (lb_ace_own_q.line == LINE_IDX_W'(l))) begin
          granted_q[l] <= 1'b0;
        end
      end

      if (ac_fire_s0) begin
        waiting_q <= 1'b1;
        age_q     <= AGE_W'(1);
      end else if (waiting_q && ace_crvalid) begin
        waiting_q <= 1'b0;
      end else if (waiting_q && (age_q != '1)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // PROPERTY CHECKS
  always_comb begin
    alias_bad_s0 = 1'b0;
    for (int unsigned i = 0; i < NUM_LINES; i++) begin
      for (int unsigned j = i + 1; j < NUM_LINES; j++) begin
        if (lb_rdp_line_held_s0[i] && lb_rdp_line_held_s0[j]
            && u_lb.line_all_tag_q[i].coherent && u_lb.line_all_tag_q[j].coherent
            && (lb_rdp_line_addr_q[i] == lb_rdp_line_addr_q[j])) begin
          alias_bad_s0 = 1'b1;
        end
      end
    end
    grant_bad_s0 = wr_fire_s0 && wr_line_op_s0
        && (!granted_q[lb_ace_wr_q.line] || (grant_addr_q[lb_ace_wr_q.line] != lb_ace_wr_q.line_addr));
    taken_bad_s0 = wr_fire_s0 && wr_line_op_s0 && taken_q[lb_ace_wr_q.line];
    late_bad_s0 = waiting_q && !ace_crvalid && (age_q >= AGE_W'(CR_BOUND));
  end

  // STRENGTHENING INVARIANT CHECKS
  // These relate the line states to the shadow and to the interconnect model
  // above, so that the ownership properties hold by induction.
  always_comb begin
    state_bad_s0       = 1'b0;
    class_bad_s0       = 1'b0;
    own_open_bad_s0    = 1'b0;
    wr_open_bad_s0     = 1'b0;
    grant_match_bad_s0 = 1'b0;
    capture_bad_s0     = u_lb.snoop_freeze_q != u_snp.lookup_valid_q;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      line_state_e state;
      logic wr_taken;
      state = u_lb.line_all_state_q[l];
      wr_taken = u_lb.line_all_wr_taken_q[l];
      line_owns_s0[l] = (state == LINE_OWNED) || (state == LINE_CLOSING)
          || ((state == LINE_EVICTING) && !wr_taken);

      if (state > LINE_SNOOPED) state_bad_s0 = 1'b1;

      // Every line on the ownership path is coherent and every line on the
      // non-coherent path is not. A failed line can come from either.
      if ((state inside {LINE_DECIDE, LINE_WAIT_DATA, LINE_REQUEST, LINE_REQUESTED, LINE_OWNED,
              LINE_CLOSING, LINE_EVICTING, LINE_LOST, LINE_SNOOPED})
          && !u_lb.line_all_tag_q[l].coherent) begin
        class_bad_s0 = 1'b1;
      end
      if ((state inside {LINE_NC_WAIT, LINE_NC_WRITING, LINE_NC_DONE})
          && u_lb.line_all_tag_q[l].coherent) begin
        class_bad_s0 = 1'b1;
      end

      // ownership request open exactly while the line waits for its fill
      if (own_active_q[l] != (state == LINE_REQUESTED)) own_open_bad_s0 = 1'b1;
      if (own_active_q[l] && ((own_op_q[l] != u_lb.line_all_op_q[l])
          || (req_addr_q[l] != u_lb.line_all_tag_q[l].line_addr)
          || ((own_op_q[l] == OWN_MAKE_UNIQUE) && (own_beat_q[l] != '0)))) begin
        own_open_bad_s0 = 1'b1;
      end

      // write open exactly while a taken write waits for its response
      if (wr_active_q[l] != (wr_taken && ((state == LINE_EVICTING)
          || (state == LINE_NC_WRITING)))) begin
        wr_open_bad_s0 = 1'b1;
      end
      if (wr_taken && !(state inside {LINE_EVICTING, LINE_NC_WRITING, LINE_NC_DONE, LINE_FAILED,
              LINE_SNOOPED})) begin
        wr_open_bad_s0 = 1'b1;
      end

      // shadow grant exactly on the lines the buffer holds Unique
      if (granted_q[l] != line_owns_s0[l]) grant_match_bad_s0 = 1'b1;
      if (granted_q[l] && (grant_addr_q[l] != u_lb.line_all_tag_q[l].line_addr)) begin
        grant_match_bad_s0 = 1'b1;
      end
      if (granted_q[l] && taken_q[l]) grant_match_bad_s0 = 1'b1;

      // lines captured at the AC handshake, seen in the lookup cycle
      if (u_snp.lookup_valid_q && u_snp.ac_owned_q[l] && !line_owns_s0[l]) capture_bad_s0 = 1'b1;
      if (u_snp.lookup_valid_q && u_snp.ac_wb_issued_q[l]
          && !((state == LINE_EVICTING) && wr_taken)) begin
        capture_bad_s0 = 1'b1;
      end
    end
  end

  // request registers towards the interconnect
  always_comb begin
    line_state_e own_state;
    line_state_e wr_state;
    own_state = u_lb.line_all_state_q[lb_ace_own_q.line];
    wr_state = u_lb.line_all_state_q[lb_ace_wr_q.line];
    own_out_bad_s0 = lb_ace_own_valid_q && ((own_state != LINE_REQUEST)
        || (lb_ace_own_q.line_addr != u_lb.line_all_tag_q[lb_ace_own_q.line].line_addr)
        || (lb_ace_own_q.op != u_lb.line_all_op_q[lb_ace_own_q.line]));
    wr_out_bad_s0 = 1'b0;
    if (u_lb.wrq_out_valid_q) begin
      if (u_lb.line_all_wr_taken_q[lb_ace_wr_q.line]
          || (lb_ace_wr_q.line_addr != u_lb.line_all_tag_q[lb_ace_wr_q.line].line_addr)) begin
        wr_out_bad_s0 = 1'b1;
      end
      if (wr_state == LINE_NC_WRITING) begin
        if (lb_ace_wr_q.op != WR_WRITE_NO_SNOOP) wr_out_bad_s0 = 1'b1;
      end else if ((wr_state != LINE_EVICTING) || !wr_line_op_s0) begin
        wr_out_bad_s0 = 1'b1;
      end
    end
  end

  // one-hot copies of a line index: request registers, snoop lock, CD read
  always_comb begin
    logic [NUM_LINES-1:0] lock_line;
    lock_line = u_lb.u_state.lock_line_onehot_q;
    copy_bad_s0 = (lb_ace_own_valid_q
        && (u_lb.ownq_out_line_onehot_q != (NUM_LINES'(1) << lb_ace_own_q.line)))
        || (u_lb.wrq_out_valid_q
        && (u_lb.wrq_out_line_onehot_q != (NUM_LINES'(1) << lb_ace_wr_q.line)))
        || (u_lb.u_state.lock_valid_q && ((lock_line == '0)
        || ((lock_line & (lock_line - 1'b1)) != '0)))
        || (u_snp.rd_busy_q && (u_snp.rd_line_onehot_q != (NUM_LINES'(1) << u_snp.rd_line_q)));
  end

  // CR wait follows the lookup by one cycle
  always_comb begin
    wait_bad_s0 = u_snp.lookup_valid_q && !(waiting_q && (age_q == AGE_W'(1)) && !ace_crvalid);
    if (waiting_q && !u_snp.lookup_valid_q && !((age_q == AGE_W'(2)) && ace_crvalid)) begin
      wait_bad_s0 = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_bad_q <= 1'b0;
      grant_bad_q <= 1'b0;
      taken_bad_q <= 1'b0;
      late_bad_q  <= 1'b0;
    end else begin
      alias_bad_q <= alias_bad_s0;
      grant_bad_q <= grant_bad_s0;
      taken_bad_q <= taken_bad_s0;
      late_bad_q  <= late_bad_s0;
    end
  end

  // PROPERTIES
  unique_owner_ap :
  assert property (@(posedge clk) !alias_bad_q);

  writeback_owned_ap :
  assert property (@(posedge clk) !grant_bad_q);

  no_writeback_taken_ap :
  assert property (@(posedge clk) !taken_bad_q);

  cr_bound_lines_ap :
  assert property (@(posedge clk) !late_bad_q);

  // STRENGTHENING INVARIANTS
  line_state_legal_ap :
  assert property (@(posedge clk) !rst_n || !state_bad_s0);

  line_class_ap :
  assert property (@(posedge clk) !rst_n || !class_bad_s0);

  own_open_ap :
  assert property (@(posedge clk) !rst_n || !own_open_bad_s0);

  own_out_ap :
  assert property (@(posedge clk) !rst_n || !own_out_bad_s0);

  wr_open_ap :
  assert property (@(posedge clk) !rst_n || !wr_open_bad_s0);

  wr_out_ap :
  assert property (@(posedge clk) !rst_n || !wr_out_bad_s0);

  grant_match_ap :
  assert property (@(posedge clk) !rst_n || !grant_match_bad_s0);

  snoop_capture_ap :
  assert property (@(posedge clk) !rst_n || !capture_bad_s0);

  cr_wait_ap :
  assert property (@(posedge clk) !rst_n || !wait_bad_s0);

  line_copies_ap :
  assert property (@(posedge clk) !rst_n || !copy_bad_s0);

  // REACHABILITY
  refill_after_take_cp :
  cover property (@(posedge clk) rst_n && refill_s0);

  writeback_after_refill_cp :
  cover property (@(posedge clk) rst_n && wr_fire_s0 && (lb_ace_wr_q.op == WR_WRITE_BACK)
      && refilled_q[lb_ace_wr_q.line]);

endmodule
