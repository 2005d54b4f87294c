// Per-line state, byte masks and the line state machine.
module hb_lb_state
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PLACEMENT
    input logic         alloc_line_place_valid_s0,
    input place_event_t alloc_line_place_s0,

    // DEVICE WORDS TAKEN
    input logic      [NUM_PORTS-1:0] ing_lb_word_valid_q,
    input dev_word_t [NUM_PORTS-1:0] ing_lb_word_q,
    input logic      [NUM_PORTS-1:0] lb_ing_word_ready_s0,

    // RETIRES
    input retire_t [NUM_PORTS-1:0] trk_lb_retire_s0,
    input logic    [NUM_PORTS-1:0][NUM_LINES-1:0] trk_lb_retire_lines_s0,

    // TRACKER STATUS
    input logic [NUM_LINES-1:0] trk_lb_line_head_s0,
    input logic [NUM_LINES-1:0] trk_lb_line_ready_s0,
    input logic [NUM_LINES-1:0] trk_lb_line_data_done_s0,
    input logic [NUM_LINES-1:0] trk_lb_rack_hold_s0,

    // ACE ENGINE
    input logic                     ace_lb_fill_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    input fill_t                    ace_lb_fill_q,           // fill data go to the RAM arbiter
    // verilator lint_on UNUSEDSIGNAL
    input logic                     ace_lb_wr_resp_valid_q,
    input wr_resp_t                 ace_lb_wr_resp_q,
    input logic                     lb_ace_own_valid_q,
    input logic     [NUM_LINES-1:0] ownq_out_line_onehot_q,
    input logic                     ace_lb_own_ready_s0,
    input logic                     wrq_out_valid_q,         // before the snoop freeze
    input logic     [NUM_LINES-1:0] wrq_out_line_onehot_q,
    input logic                     wrq_out_ready_s0,

    // SNOOPS
    input logic      snp_lb_freeze_s0,
    input logic      snp_lb_take_valid_s1,
    input snp_take_t snp_lb_take_s1,
    input logic      snp_lb_unlock_s0,

    // QUEUES AND EVICTION
    input logic [NUM_LINES-1:0] ownq_line_push_s0,
    input logic [NUM_LINES-1:0] wrq_line_push_s0,
    input logic [NUM_LINES-1:0] evict_line_close_s0,

    // READ PATH
    input logic [NUM_LINES-1:0] rdp_lb_line_close_s0,

    // REGISTERS
    input logic [NUM_WINDOWS-1:0] reg_lb_close_windows_q,

    // LINE STATE
    output line_state_vec_t                  line_all_state_q,
    output line_tag_vec_t                    line_all_tag_q,
    output line_mask_vec_t                   line_all_sel_q,
    output line_mask_vec_t                   line_all_span_q,
    output line_mask_vec_t                   line_all_strb_q,
    output logic            [ NUM_LINES-1:0] line_all_dirty_q,
    output own_op_e         [ NUM_LINES-1:0] line_all_op_q,
    output logic            [ NUM_LINES-1:0] line_all_queued_q,
    output logic            [ NUM_LINES-1:0] line_all_span_empty_s0,
    output logic            [ NUM_LINES-1:0] line_all_written_full_s0,
    output logic            [ NUM_LINES-1:0] line_evict_activity_s0,
    output logic            [ NUM_LINES-1:0] line_ownq_want_s0,
    input  logic            [LINE_IDX_W-1:0] ownq_head_line_s0,
    output logic                             line_ownq_head_emptying_s0,
    output logic            [ NUM_LINES-1:0] line_all_wr_taken_q,
    output logic            [ NUM_LINES-1:0] line_all_rd_close_q,
    output logic            [ NUM_LINES-1:0] line_snoop_steal_s0,
    output logic                             line_wr_cancel_s0,

    // STATUS TO NEIGHBOURS
    output logic       [NUM_LINES-1:0] lb_trk_commit_ok_q,
    output logic       [NUM_LINES-1:0] lb_trk_line_err_q,
    output logic       [NUM_LINES-1:0] lb_trk_owned_set_q,
    output logic       [NUM_LINES-1:0] lb_ace_rack_ok_s0,
    output logic       [NUM_LINES-1:0] lb_snp_line_owned_s0,
    output logic       [NUM_LINES-1:0] lb_snp_line_wb_issued_s0,
    output logic       [NUM_LINES-1:0] lb_snp_line_dirty_s0,
    output logic                       lb_reg_window_busy_s0,
    output err_event_t                 lb_reg_err_q,
    output err_count_t                 lb_reg_err_count_q         // events behind the record
);

  // RETIRE AND WORD MASKS
  logic [NUM_PORTS-1:0][    LINE_BYTES-1:0]                 retire_span_s0;
  logic [NUM_PORTS-1:0][    LINE_BYTES-1:0]                 word_mask_s0;
  logic [NUM_PORTS-1:0]                                     word_fire_s0;
  logic [NUM_PORTS-1:0][WORDS_PER_LINE-1:0][ACE_STRB_W-1:0] word_lanes_s0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      retire_span_s0[p] = span_mask(trk_lb_retire_s0[p].byte_lo, trk_lb_retire_s0[p].byte_hi);
      word_fire_s0[p]   = ing_lb_word_valid_q[p] && lb_ing_word_ready_s0[p];
      for (int unsigned w = 0; w < WORDS_PER_LINE; w++) begin
        word_lanes_s0[p][w] = ing_lb_word_q[p].word_onehot[w] ? ing_lb_word_q[p].strb : '0;
      end
      word_mask_s0[p] = LINE_BYTES'(word_lanes_s0[p]);
    end
  end

  // LINE EVENTS
  logic [NUM_LINES-1:0][LINE_BYTES-1:0] clear_s0;
  logic [NUM_LINES-1:0][LINE_BYTES-1:0] commit_s0;
  logic [NUM_LINES-1:0][LINE_BYTES-1:0] set_s0;
  logic [NUM_LINES-1:0][LINE_BYTES-1:0] place_span_s0;
  logic [NUM_LINES-1:0]                 place_s0;
  logic [NUM_LINES-1:0]                 place_new_s0;
  logic [NUM_LINES-1:0]                 commit_hit_s0;
  logic [NUM_LINES-1:0]                 fill_last_s0;
  logic [NUM_LINES-1:0]                 wr_resp_s0;
  logic [NUM_LINES-1:0]                 own_out_s0;
  logic [NUM_LINES-1:0]                 own_accept_s0;
  logic [NUM_LINES-1:0]                 wr_take_s0;
  logic [NUM_LINES-1:0]                 wr_issued_s0;
  logic [NUM_LINES-1:0]                 snoop_hit_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      clear_s0[l] = '0;
      commit_s0[l] = '0;
      set_s0[l] = '0;
      commit_hit_s0[l] = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (trk_lb_retire_lines_s0[p][l]) begin
          clear_s0[l] |= retire_span_s0[p];
          if (!trk_lb_retire_s0[p].drop) begin
            commit_s0[l] |= retire_span_s0[p];
            commit_hit_s0[l] = 1'b1;
          end
        end
        if (word_fire_s0[p] && ing_lb_word_q[p].line_onehot[l]) begin
          set_s0[l] |= word_mask_s0[p];
        end
      end

      place_s0[l] = alloc_line_place_valid_s0 && (alloc_line_place_s0.line == LINE_IDX_W'(l));
      place_new_s0[l] = place_s0[l] && alloc_line_place_s0.is_new;
      place_span_s0[l] = place_s0[l] ? alloc_line_place_s0.span : '0;
      fill_last_s0[l] = ace_lb_fill_valid_q && ace_lb_fill_q.last
          && ace_lb_fill_q.line_onehot[l] && (line_all_state_q[l] == LINE_REQUESTED);
      wr_resp_s0[l] = ace_lb_wr_resp_valid_q && ace_lb_wr_resp_q.line_onehot[l];
      own_out_s0[l] = lb_ace_own_valid_q && ownq_out_line_onehot_q[l];
      own_accept_s0[l] = own_out_s0[l] && ace_lb_own_ready_s0;
      wr_take_s0[l] = wrq_out_valid_q && wrq_out_ready_s0 && wrq_out_line_onehot_q[l];
      wr_issued_s0[l] = line_all_wr_taken_q[l] || wr_take_s0[l];
      snoop_hit_s0[l] = snp_lb_take_valid_s1 && snp_lb_take_s1.line_onehot[l];
    end
  end

  // SNOOP CLASSES
  // A WriteBack that the engine takes in the snoop cycle counts as issued,
  // because its AW can no longer be withdrawn. Its B reaches the line one
  // cycle after the B handshake, so a line whose B arrives in this cycle is
  // already released at the port and answers as not held.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      lb_snp_line_owned_s0[l] = (line_all_state_q[l] == LINE_OWNED)
          || (line_all_state_q[l] == LINE_CLOSING)
          || ((line_all_state_q[l] == LINE_EVICTING) && !wr_issued_s0[l]);
      lb_snp_line_wb_issued_s0[l] = (line_all_state_q[l] == LINE_EVICTING) && wr_issued_s0[l]
          && line_all_dirty_q[l] && !wr_resp_s0[l];
      line_snoop_steal_s0[l] = snoop_hit_s0[l] && snp_lb_take_s1.invalidate
          && lb_snp_line_owned_s0[l];
    end
  end

  // SNOOP LOCK
  // One snoop is in flight at a time, so a single lock covers every line.
  logic                 lock_valid_q;
  logic [NUM_LINES-1:0] lock_line_onehot_q;
  logic                 lock_valid_d_s0;
  logic [NUM_LINES-1:0] lock_next_s0;

  assign lock_valid_d_s0 = snp_lb_take_valid_s1 || (lock_valid_q && !snp_lb_unlock_s0);

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      lock_next_s0[l] = snoop_hit_s0[l]
          || (lock_valid_q && !snp_lb_unlock_s0 && lock_line_onehot_q[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_valid_q <= 1'b0;
      lock_line_onehot_q <= '0;
    end else begin
      if (lock_valid_d_s0 != lock_valid_q) lock_valid_q <= lock_valid_d_s0;
      if (snp_lb_take_valid_s1) lock_line_onehot_q <= snp_lb_take_s1.line_onehot;
    end
  end

  // NEXT LINE STATE
  line_state_e    [NUM_LINES-1:0]                 state_d_s0;
  own_op_e        [NUM_LINES-1:0]                 op_d_s0;
  logic           [NUM_LINES-1:0]                 release_s0;
  logic           [NUM_LINES-1:0]                 illegal_s0;
  logic           [NUM_LINES-1:0]                 own_err_s0;
  logic           [NUM_LINES-1:0]                 nc_err_s0;
  logic           [NUM_LINES-1:0]                 wb_err_s0;
  logic           [NUM_LINES-1:0][LINE_BYTES-1:0] span_next_s0;
  logic           [NUM_LINES-1:0][LINE_BYTES-1:0] commit_bits_s0;
  line_mask_vec_t                                 written_q;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      span_next_s0[l] = (line_all_span_q[l] & ~clear_s0[l]) | place_span_s0[l];
      commit_bits_s0[l] = line_all_strb_q[l] & commit_s0[l];
      state_d_s0[l] = line_all_state_q[l];
      op_d_s0[l] = line_all_op_q[l];
      illegal_s0[l] = 1'b0;
      own_err_s0[l] = 1'b0;
      nc_err_s0[l] = 1'b0;
      wb_err_s0[l] = 1'b0;

      if (line_snoop_steal_s0[l]) begin
        // A taken line keeps its live writes and their pending bytes.
        state_d_s0[l] = (span_next_s0[l] != '0) ? LINE_LOST : LINE_SNOOPED;
        op_d_s0[l] = OWN_READ_UNIQUE;
      end else begin
        case (line_all_state_q[l])
          LINE_FREE: begin
            if (place_new_s0[l]) begin
              op_d_s0[l] = OWN_READ_UNIQUE;
              if (!alloc_line_place_s0.tag.coherent) begin
                state_d_s0[l] = LINE_NC_WAIT;
              end else if (alloc_line_place_s0.span == '1) begin
                state_d_s0[l] = LINE_DECIDE;
              end else begin
                state_d_s0[l] = LINE_REQUEST;
              end
            end
          end

          LINE_DECIDE: begin
            if (span_next_s0[l] == '0) begin
              state_d_s0[l] = LINE_FREE;
            end else if (trk_lb_line_head_s0[l]) begin
              state_d_s0[l] = LINE_WAIT_DATA;
            end else begin
              state_d_s0[l] = LINE_REQUEST;
            end
          end

          LINE_WAIT_DATA: begin
            if (span_next_s0[l] == '0) begin
              state_d_s0[l] = LINE_FREE;
            end else if (trk_lb_line_data_done_s0[l]) begin
              state_d_s0[l] = LINE_REQUEST;
              if (trk_lb_line_ready_s0[l] && (line_all_strb_q[l] == '1)) begin
                op_d_s0[l] = OWN_MAKE_UNIQUE;
              end
            end
          end

          // A request in the output register must complete, so only a line
          // still queued or unqueued may give up.
          LINE_REQUEST: begin
            if (own_accept_s0[l]) begin
              state_d_s0[l] = LINE_REQUESTED;
            end else if ((span_next_s0[l] == '0) && !own_out_s0[l]) begin
              state_d_s0[l] = LINE_FREE;
            end
          end

          LINE_REQUESTED: begin
            if (fill_last_s0[l]) begin
              own_err_s0[l] = ace_lb_fill_q.err_onehot[l];
              state_d_s0[l] = ace_lb_fill_q.err_onehot[l] ? LINE_FAILED : LINE_OWNED;
            end
          end

          LINE_OWNED: begin
            if (wrq_line_push_s0[l]) begin
              state_d_s0[l] = LINE_EVICTING;
            end else if (evict_line_close_s0[l]) begin
              state_d_s0[l] = LINE_CLOSING;
            end
          end

          LINE_CLOSING: begin
            if (wrq_line_push_s0[l]) state_d_s0[l] = LINE_EVICTING;
          end

          LINE_EVICTING: begin
            if (wr_resp_s0[l]) begin
              wb_err_s0[l]  = ace_lb_wr_resp_q.err_onehot[l];
              state_d_s0[l] = lock_next_s0[l] ? LINE_SNOOPED : LINE_FREE;
            end
          end

          LINE_NC_WAIT: begin
            if (span_next_s0[l] == '0) begin
              state_d_s0[l] = LINE_FREE;
            end else if (wrq_line_push_s0[l]) begin
              state_d_s0[l] = LINE_NC_WRITING;
            end
          end

          LINE_NC_WRITING: begin
            if (wr_resp_s0[l]) begin
              nc_err_s0[l]  = ace_lb_wr_resp_q.err_onehot[l];
              state_d_s0[l] = ace_lb_wr_resp_q.err_onehot[l] ? LINE_FAILED : LINE_NC_DONE;
            end
          end

          LINE_NC_DONE, LINE_FAILED: begin
            if (span_next_s0[l] == '0) state_d_s0[l] = LINE_FREE;
          end

          LINE_LOST: begin
            if (!lock_next_s0[l]) begin
              state_d_s0[l] = (span_next_s0[l] == '0) ? LINE_FREE : LINE_REQUEST;
            end
          end

          LINE_SNOOPED: begin
            if (!lock_next_s0[l]) state_d_s0[l] = LINE_FREE;
          end

          default: begin
            illegal_s0[l] = 1'b1;
          end
        endcase
      end

      release_s0[l] = (line_all_state_q[l] != LINE_FREE) && (state_d_s0[l] == LINE_FREE);
    end
  end

  // LINE REGISTERS
  // A released line clears every field in the same edge, so a reused index
  // never inherits masks from its previous address.
  logic [NUM_LINES-1:0] mask_en_s0;
  logic [NUM_LINES-1:0] tag_en_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      mask_en_s0[l] = place_s0[l] || (clear_s0[l] != '0) || (set_s0[l] != '0)
          || release_s0[l] || fill_last_s0[l] || line_snoop_steal_s0[l];
      tag_en_s0[l] = place_new_s0[l] || release_s0[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        line_all_state_q[l] <= LINE_FREE;
        line_all_op_q[l]    <= OWN_READ_UNIQUE;
      end
      line_all_queued_q   <= '0;
      line_all_tag_q      <= '0;
      line_all_sel_q      <= '0;
      line_all_span_q     <= '0;
      line_all_strb_q     <= '0;
      line_all_dirty_q    <= '0;
      written_q           <= '0;
      line_all_wr_taken_q <= '0;
      line_all_rd_close_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        if (state_d_s0[l] != line_all_state_q[l]) line_all_state_q[l] <= state_d_s0[l];
        if (op_d_s0[l] != line_all_op_q[l]) line_all_op_q[l] <= op_d_s0[l];
        if (ownq_line_push_s0[l] || line_all_queued_q[l]) begin
          line_all_queued_q[l] <= (state_d_s0[l] == LINE_REQUEST);
        end

        // A read waiting on the line keeps it closed until it is released.
        if ((rdp_lb_line_close_s0[l] && !line_all_rd_close_q[l]) || release_s0[l]) begin
          line_all_rd_close_q[l] <= !release_s0[l];
        end

        if (wr_take_s0[l] || (line_all_wr_taken_q[l] && release_s0[l])) begin
          line_all_wr_taken_q[l] <= !release_s0[l];
        end

        if (tag_en_s0[l]) begin
          line_all_tag_q[l] <= release_s0[l] ? '0 : alloc_line_place_s0.tag;
        end

        if (mask_en_s0[l]) begin
          if (release_s0[l]) begin
            line_all_sel_q[l]   <= '0;
            line_all_span_q[l]  <= '0;
            line_all_strb_q[l]  <= '0;
            line_all_dirty_q[l] <= 1'b0;
            written_q[l]        <= '0;
          end else if (place_new_s0[l]) begin
            line_all_sel_q[l]   <= '0;
            line_all_span_q[l]  <= alloc_line_place_s0.span;
            line_all_strb_q[l]  <= '0;
            line_all_dirty_q[l] <= 1'b0;
            written_q[l]        <= '0;
          end else if (line_snoop_steal_s0[l]) begin
            // Commits of this cycle still flip sel, so the snoop data hold them.
            line_all_sel_q[l]   <= line_all_sel_q[l] ^ commit_bits_s0[l];
            line_all_span_q[l]  <= span_next_s0[l];
            line_all_strb_q[l]  <= (line_all_strb_q[l] & ~clear_s0[l]) | set_s0[l];
            line_all_dirty_q[l] <= 1'b0;
            written_q[l]        <= '0;
          end else begin
            line_all_sel_q[l] <= line_all_sel_q[l] ^ commit_bits_s0[l];
            line_all_span_q[l] <= span_next_s0[l];
            line_all_strb_q[l] <= (line_all_strb_q[l] & ~clear_s0[l]) | set_s0[l];
            line_all_dirty_q[l] <= line_all_dirty_q[l] || (commit_bits_s0[l] != '0)
                || (fill_last_s0[l] && !ace_lb_fill_q.err_onehot[l] && ace_lb_fill_q.pass_dirty);
            written_q[l] <= written_q[l] | commit_bits_s0[l];
          end
        end
      end
    end
  end

  // SUMMARIES
  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      line_all_span_empty_s0[l] = (line_all_span_q[l] == '0);
      line_all_written_full_s0[l] = (written_q[l] == '1);
      line_evict_activity_s0[l] = place_s0[l] || commit_hit_s0[l];
      line_ownq_want_s0[l] = (line_all_state_q[l] == LINE_REQUEST) && !line_all_queued_q[l];
      lb_snp_line_dirty_s0[l] = line_all_dirty_q[l] || (commit_bits_s0[l] != '0);
    end
  end

  // OWNERSHIP QUEUE HEAD
  // The next span of the head line is formed for that line alone. Picking it
  // from the per-line results would put the retire broadcast to every line
  // and a pick of one line on the path from the tracker's retire pick to the
  // queue, which misses the clock.
  logic [LINE_BYTES-1:0] head_clear_s0;
  logic [LINE_BYTES-1:0] head_place_span_s0;

  always_comb begin
    head_clear_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (trk_lb_retire_lines_s0[p][ownq_head_line_s0]) head_clear_s0 |= retire_span_s0[p];
    end
    head_place_span_s0 = (alloc_line_place_valid_s0 && (alloc_line_place_s0.line == ownq_head_line_s0))
        ? alloc_line_place_s0.span : '0;
    line_ownq_head_emptying_s0 =
        (((line_all_span_q[ownq_head_line_s0] & ~head_clear_s0) | head_place_span_s0) == '0);
  end

  // A WriteBack of a stolen line is withdrawn from the output register here.
  // An entry still in the ring goes stale, because its line no longer evicts.
  assign line_wr_cancel_s0 = wrq_out_valid_q
      && ((line_snoop_steal_s0 & wrq_out_line_onehot_q) != '0);

  // TRACKER EVENTS
  // No line commits in the cycle after an AC handshake, because the snoop
  // takes its line only then and its data must match the captured state.
  logic [NUM_LINES-1:0] commit_ok_d_s0;
  logic [NUM_LINES-1:0] owned_set_d_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      commit_ok_d_s0[l] = ((state_d_s0[l] == LINE_OWNED) || (state_d_s0[l] == LINE_CLOSING)
          || (state_d_s0[l] == LINE_NC_DONE)) && !lock_next_s0[l];
      owned_set_d_s0[l] = fill_last_s0[l] && !ace_lb_fill_q.err_onehot[l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_trk_commit_ok_q <= '0;
    end else begin
      lb_trk_commit_ok_q <= snp_lb_freeze_s0 ? '0 : commit_ok_d_s0;
    end
  end

  // Line errors and ownership grants are one-cycle events.
  logic [NUM_LINES-1:0] line_err_d_s0;
  logic                 line_event_en_s0;

  assign line_err_d_s0 = own_err_s0 | nc_err_s0;
  assign line_event_en_s0 = ((line_err_d_s0 | owned_set_d_s0) != '0)
      || ((lb_trk_line_err_q | lb_trk_owned_set_q) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_trk_line_err_q  <= '0;
      lb_trk_owned_set_q <= '0;
    end else if (line_event_en_s0) begin
      lb_trk_line_err_q  <= line_err_d_s0;
      lb_trk_owned_set_q <= owned_set_d_s0;
    end
  end

  // ACE AND REGISTER STATUS
  always_comb begin
    lb_reg_window_busy_s0 = 1'b0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      lb_ace_rack_ok_s0[l] = ((line_all_state_q[l] == LINE_OWNED)
          || (line_all_state_q[l] == LINE_CLOSING) || (line_all_state_q[l] == LINE_EVICTING))
          && !trk_lb_rack_hold_s0[l];
      if ((line_all_state_q[l] != LINE_FREE) && reg_lb_close_windows_q[line_all_tag_q[l].window])
      begin
        lb_reg_window_busy_s0 = 1'b1;
      end
    end
  end

  // ERROR LOG
  // Ownership and write errors can land in one cycle. Both are counted and
  // the ownership record is kept. A fatal record waits for a cycle without
  // them and counts when it leaves.
  logic                         own_err_any_s0;
  logic                         wr_err_any_s0;
  logic       [LINE_ADDR_W-1:0] own_err_addr_s0;
  logic       [LINE_ADDR_W-1:0] wr_err_addr_s0;
  logic                         fatal_logged_q;
  logic                         fatal_new_s0;
  logic                         fatal_out_s0;
  err_event_t                   err_d_s0;
  err_count_t                   err_count_d_s0;
  logic                         err_en_s0;

  assign own_err_any_s0 = (own_err_s0 != '0);
  assign wr_err_any_s0  = ((nc_err_s0 | wb_err_s0) != '0);
  assign fatal_new_s0   = (illegal_s0 != '0) && !fatal_logged_q;
  assign fatal_out_s0   = fatal_new_s0 && !own_err_any_s0 && !wr_err_any_s0;

  // The tag is selected with the response's own per-line event, which is
  // formed here. A select on the response's register would hang every tag
  // bit on that register.
  always_comb begin
    own_err_addr_s0 = '0;
    wr_err_addr_s0  = '0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if (fill_last_s0[l]) own_err_addr_s0 |= line_all_tag_q[l].line_addr;
      if (wr_resp_s0[l]) wr_err_addr_s0 |= line_all_tag_q[l].line_addr;
    end
  end

  always_comb begin
    err_d_s0 = '0;
    if (own_err_any_s0) begin
      err_d_s0.valid = 1'b1;
      err_d_s0.code  = ERR_OWN_RESP;
      err_d_s0.addr  = {own_err_addr_s0, LINE_OFS_W'(0)};
    end else if (wr_err_any_s0) begin
      err_d_s0.valid = 1'b1;
      err_d_s0.code  = ERR_WRITE_RESP;
      err_d_s0.addr  = {wr_err_addr_s0, LINE_OFS_W'(0)};
    end else if (fatal_out_s0) begin
      err_d_s0.valid = 1'b1;
      err_d_s0.code  = ERR_FATAL_STATE;
    end
  end

  assign err_count_d_s0 = ERR_INC_W'(own_err_any_s0) + ERR_INC_W'(wr_err_any_s0) +
      ERR_INC_W'(fatal_out_s0);
  assign err_en_s0 = err_d_s0.valid || lb_reg_err_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_reg_err_q       <= '0;
      lb_reg_err_count_q <= '0;
      fatal_logged_q     <= 1'b0;
    end else begin
      if (err_en_s0) begin
        lb_reg_err_q       <= err_d_s0;
        lb_reg_err_count_q <= err_count_d_s0;
      end
      if (fatal_out_s0) fatal_logged_q <= 1'b1;
    end
  end

endmodule
