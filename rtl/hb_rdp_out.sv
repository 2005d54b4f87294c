// Device R channel of one port: head piece choice, beat stepping and lane steering.
module hb_rdp_out
  import hb_pkg::*;
  import hb_rdp_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // SLOT TABLE
    input logic           [NUM_RD_SLOTS-1:0]                 slot_all_valid_q,
    input logic           [NUM_RD_SLOTS-1:0]                 slot_all_head_s0,
    input rdp_piece_vec_t                                    slot_all_piece_q,
    input logic           [NUM_RD_SLOTS-1:0][BEAT_CNT_W-1:0] slot_all_received_q,
    input axi_resp_e      [NUM_RD_SLOTS-1:0][LINE_BYTES-1:0] slot_all_resp_q,

    // BEAT BEING WRITTEN
    input logic                       beat_out_valid_s0,
    input logic      [ RD_SLOT_W-1:0] beat_out_slot_s0,
    input logic      [WORD_IDX_W-1:0] beat_out_word_s0,
    input logic      [BEAT_CNT_W-1:0] beat_out_index_s0,
    input logic      [ACE_DATA_W-1:0] beat_out_data_s0,
    input axi_resp_e                  beat_out_resp_s0,

    // SLOT RAM READ
    output logic                            out_ram_rd_valid_s0,
    output logic [RD_SLOT_W+WORD_IDX_W-1:0] out_ram_rd_addr_s0,
    input  logic                            ram_out_rd_grant_s0,
    input  logic [          ACE_DATA_W-1:0] ram_out_rd_data_s1,

    // DEVICE R
    output logic                  dev_rvalid,
    input  logic                  dev_rready,
    output logic [  AXI_ID_W-1:0] dev_rid,
    output logic [AXI_DATA_W-1:0] dev_rdata,
    output logic [           1:0] dev_rresp,
    output logic                  dev_rlast,

    // SLOT RELEASE AND STATUS
    output logic                 out_slot_done_s0,
    output logic [RD_SLOT_W-1:0] out_slot_done_idx_s0,
    output logic                 out_fatal_s0
);

  // ENGINE STATE
  out_state_e                    state_q;
  logic       [   RD_SLOT_W-1:0] slot_q;
  logic       [  LINE_OFS_W-1:0] ofs_q;
  logic       [  BEAT_CNT_W-1:0] index_q;
  logic                          buf_valid_q;
  logic       [  WORD_IDX_W-1:0] buf_word_q;
  logic       [  BEAT_CNT_W-1:0] buf_count_q;  // beats of the piece the buffer holds
  logic       [  ACE_DATA_W-1:0] buf_data_q;
  logic                          fetch_valid_q;  // RAM read issued last cycle
  logic       [  WORD_IDX_W-1:0] fetch_word_q;
  logic       [  BEAT_CNT_W-1:0] fetch_count_q;

  // HEAD PIECE CHOICE
  // Only a head piece whose first beat is written or arriving is started, so
  // a slow ID never holds the port from a ready one.
  logic       [NUM_RD_SLOTS-1:0] candidate_s0;
  logic       [NUM_RD_SLOTS-1:0] candidate_high_s0;
  logic       [   RD_SLOT_W-1:0] priority_slot_q;
  logic                          pick_any_s0;
  logic       [   RD_SLOT_W-1:0] pick_slot_s0;

  always_comb begin
    for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
      candidate_s0[s] = slot_all_valid_q[s] && slot_all_head_s0[s]
          && (slot_all_piece_q[s].port == PORT_IDX_W'(PORT))
          && (slot_all_piece_q[s].err || (slot_all_received_q[s] != '0)
              || (beat_out_valid_s0 && (beat_out_slot_s0 == RD_SLOT_W'(s))));
      candidate_high_s0[s] = candidate_s0[s] && (RD_SLOT_W'(s) >= priority_slot_q);
    end
  end

  always_comb begin
    pick_any_s0  = 1'b0;
    pick_slot_s0 = '0;
    for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
      if (candidate_s0[s] && !pick_any_s0) begin
        pick_any_s0  = 1'b1;
        pick_slot_s0 = RD_SLOT_W'(s);
      end
    end
    for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
      if (candidate_high_s0[s]
          && ((candidate_high_s0 & ((NUM_RD_SLOTS'(1) << s) - 1'b1)) == '0)) begin
        pick_slot_s0 = RD_SLOT_W'(s);
      end
    end
  end

  // CURRENT BEAT
  logic                        illegal_s0;
  logic                        idle_s0;
  logic                        active_s0;
  logic       [ RD_SLOT_W-1:0] cur_slot_s0;
  // verilator lint_off UNUSEDSIGNAL
  rdp_piece_t                  cur_piece_s0;  // the line address is not needed here
  // verilator lint_on UNUSEDSIGNAL
  logic       [LINE_OFS_W-1:0] cur_ofs_s0;
  logic       [BEAT_CNT_W-1:0] cur_index_s0;
  logic       [WORD_IDX_W-1:0] cur_word_s0;
  logic       [BEAT_CNT_W-1:0] cur_received_s0;
  logic                        from_buf_s0;
  logic                        from_ram_s0;
  logic                        from_beat_s0;
  logic                        have_data_s0;
  logic       [ACE_DATA_W-1:0] word_data_s0;
  axi_resp_e                   word_resp_s0;
  logic                        out_free_s0;
  logic                        send_s0;
  logic                        piece_end_s0;
  logic       [LINE_OFS_W-1:0] step_ofs_s0;
  logic       [WORD_IDX_W-1:0] step_word_s0;
  logic       [BEAT_CNT_W-1:0] step_index_s0;

  assign illegal_s0 = (state_q != OUT_IDLE) && (state_q != OUT_STREAM);
  assign idle_s0 = (state_q == OUT_IDLE);
  assign active_s0 = (idle_s0 && pick_any_s0) || (state_q == OUT_STREAM);
  assign cur_slot_s0 = idle_s0 ? pick_slot_s0 : slot_q;
  assign cur_piece_s0 = slot_all_piece_q[cur_slot_s0];
  assign cur_ofs_s0 = idle_s0 ? cur_piece_s0.first_ofs : ofs_q;
  assign cur_index_s0 = idle_s0 ? '0 : index_q;
  assign cur_word_s0 = cur_ofs_s0[LINE_OFS_W-1:ACE_WORD_SIZE];
  assign cur_received_s0 = slot_all_received_q[cur_slot_s0];

  // A buffered or fetched word holds the beats written before its read, and
  // both always belong to the streaming slot.
  assign from_buf_s0 = !idle_s0 && buf_valid_q && (buf_word_q == cur_word_s0)
      && (cur_index_s0 < buf_count_q);
  assign from_ram_s0 = !idle_s0 && fetch_valid_q && (fetch_word_q == cur_word_s0)
      && (cur_index_s0 < fetch_count_q);
  assign from_beat_s0 = beat_out_valid_s0 && (beat_out_slot_s0 == cur_slot_s0)
      && (beat_out_index_s0 == cur_index_s0);
  assign have_data_s0 = cur_piece_s0.err || from_buf_s0 || from_ram_s0 || from_beat_s0;

  always_comb begin
    word_data_s0 = buf_data_q;
    word_resp_s0 = slot_all_resp_q[cur_slot_s0][cur_ofs_s0];
    if (cur_piece_s0.err) begin
      word_data_s0 = '0;
      word_resp_s0 = cur_piece_s0.err_resp;
    end else if (from_beat_s0) begin
      word_data_s0 = beat_out_data_s0;
      word_resp_s0 = beat_out_resp_s0;
    end else if (from_ram_s0) begin
      word_data_s0 = ram_out_rd_data_s1;
    end
  end

  assign out_free_s0 = !dev_rvalid || dev_rready;
  assign send_s0 = active_s0 && out_free_s0 && have_data_s0;
  assign piece_end_s0 = send_s0 && (cur_index_s0 == cur_piece_s0.beats_m1);
  assign step_ofs_s0 = next_ofs(cur_ofs_s0, cur_piece_s0.size, cur_piece_s0.wrap_mask);
  assign step_word_s0 = step_ofs_s0[LINE_OFS_W-1:ACE_WORD_SIZE];
  assign step_index_s0 = cur_index_s0 + 1'b1;

  // SLOT RAM READ
  // The word of the next beat is fetched while the current beat goes out, so
  // beats leave one per cycle from RAM data too. A word that an R beat writes
  // in this cycle is not read, because the macro leaves that undefined.
  logic                  next_covered_s0;
  logic                  fetch_want_s0;
  logic [WORD_IDX_W-1:0] fetch_word_s0;

  assign next_covered_s0 = (step_word_s0 == cur_word_s0) && ((from_ram_s0
      && (step_index_s0 < fetch_count_q)) || (!from_ram_s0 && buf_valid_q
      && (buf_word_q == cur_word_s0) && (step_index_s0 < buf_count_q)));

  always_comb begin
    fetch_want_s0 = 1'b0;
    fetch_word_s0 = cur_word_s0;
    if (active_s0 && !cur_piece_s0.err) begin
      if (send_s0) begin
        fetch_word_s0 = step_word_s0;
        fetch_want_s0 = !piece_end_s0 && !next_covered_s0 && (cur_received_s0 > step_index_s0);
      end else begin
        fetch_want_s0 = !have_data_s0 && (cur_received_s0 > cur_index_s0);
      end
    end
  end

  assign out_ram_rd_valid_s0 = fetch_want_s0 && !(beat_out_valid_s0
      && (beat_out_slot_s0 == cur_slot_s0) && (beat_out_word_s0 == fetch_word_s0));
  assign out_ram_rd_addr_s0 = {cur_slot_s0, fetch_word_s0};

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= OUT_IDLE;
      slot_q          <= '0;
      ofs_q           <= '0;
      index_q         <= '0;
      buf_valid_q     <= 1'b0;
      buf_word_q      <= '0;
      buf_count_q     <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_word_q    <= '0;
      fetch_count_q   <= '0;
      priority_slot_q <= '0;
    end else if (!illegal_s0) begin
      if (idle_s0 && pick_any_s0 && !piece_end_s0) begin
        state_q <= OUT_STREAM;
      end else if (!idle_s0 && piece_end_s0) begin
        state_q <= OUT_IDLE;
      end

      if (idle_s0 && pick_any_s0) begin
        slot_q <= pick_slot_s0;
        priority_slot_q <= pick_slot_s0 + 1'b1;
      end

      if (send_s0 || (idle_s0 && pick_any_s0)) begin
        ofs_q   <= send_s0 ? step_ofs_s0 : cur_ofs_s0;
        index_q <= send_s0 ? step_index_s0 : cur_index_s0;
      end

      if (fetch_valid_q || piece_end_s0 || (idle_s0 && buf_valid_q)) begin
        buf_valid_q <= fetch_valid_q && !piece_end_s0 && !idle_s0;
      end
      if (fetch_valid_q) begin
        buf_word_q  <= fetch_word_q;
        buf_count_q <= fetch_count_q;
      end

      if (fetch_valid_q || ram_out_rd_grant_s0) begin
        fetch_valid_q <= ram_out_rd_grant_s0;
      end
      if (ram_out_rd_grant_s0) begin
        fetch_word_q  <= fetch_word_s0;
        fetch_count_q <= cur_received_s0;
      end
    end
  end

  // Buffer data are qualified by buf_valid_q and carry no reset.
  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      buf_data_q <= ram_out_rd_data_s1;
    end
  end

  // DEVICE R REGISTER
  logic [AXI_DATA_W-1:0] lane_data_s0;

  // A beat carries the half of its 16-byte word that its address selects,
  // which puts narrow data on the lanes AXI expects.
  assign lane_data_s0 = cur_ofs_s0[ACE_WORD_SIZE-1] ? word_data_s0[ACE_DATA_W-1:AXI_DATA_W]
      : word_data_s0[AXI_DATA_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_rvalid <= 1'b0;
    end else if (out_free_s0) begin
      dev_rvalid <= send_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_rid   <= '0;
      dev_rdata <= '0;
      dev_rresp <= '0;
      dev_rlast <= 1'b0;
    end else if (send_s0) begin
      dev_rid   <= cur_piece_s0.id;
      dev_rdata <= lane_data_s0;
      dev_rresp <= word_resp_s0;
      dev_rlast <= cur_piece_s0.last && (cur_index_s0 == cur_piece_s0.beats_m1);
    end
  end

  assign out_slot_done_s0     = piece_end_s0;
  assign out_slot_done_idx_s0 = cur_slot_s0;
  assign out_fatal_s0         = illegal_s0;

endmodule
