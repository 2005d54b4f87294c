// Device B entries of one port, reserved at AW acceptance and answered in acceptance order.
module hb_ingress_bq
  import hb_pkg::*;
  import hb_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // RESERVE AT AW ACCEPTANCE
    input  logic                aw_bq_reserve_s0,
    input  logic [AXI_ID_W-1:0] aw_bq_id_s0,
    output logic [BQ_IDX_W-1:0] bq_aw_next_idx_q,
    output logic                bq_aw_room_s0,

    // DECODE
    input logic       aw_bq_dec_valid_s0,
    input bq_decode_t aw_bq_dec_s0,

    // ERROR BURST BEATS TAKEN
    input logic                wc_bq_done_valid_s0,
    input logic [BQ_IDX_W-1:0] wc_bq_done_idx_s0,

    // PIECE RETIRES
    input logic          trk_ing_retire_valid_s0,
    input piece_retire_t trk_ing_retire_s0,

    // NON-COHERENT BURST FINISHED
    output logic bq_aw_nc_done_q,

    // DEVICE B
    output logic                dev_bvalid,
    input  logic                dev_bready,
    output logic [AXI_ID_W-1:0] dev_bid,
    output logic [         1:0] dev_bresp
);

  localparam logic [BQ_CNT_W-1:0] ENTRIES = BQ_CNT_W'(BQ_DEPTH);
  localparam logic [BQ_IDX_W-1:0] LAST_IDX = BQ_IDX_W'(BQ_DEPTH - 1);
  localparam logic [BURST_PIECES_W-1:0] ONE_PIECE = BURST_PIECES_W'(1);

  bq_entry_t [BQ_DEPTH-1:0] entry_q;
  bq_entry_t [BQ_DEPTH-1:0] entry_d;
  logic      [BQ_DEPTH-1:0] entry_en_s0;
  logic      [BQ_DEPTH-1:0] nc_done_s0;
  logic      [BQ_CNT_W-1:0] count_q;
  logic      [BQ_CNT_W-1:0] count_d;
  logic      [BQ_IDX_W-1:0] rd_ptr_q;
  logic      [BQ_IDX_W-1:0] wr_ptr_q;
  // verilator lint_off UNUSEDSIGNAL
  bq_entry_t                head_s0;  // the B needs no coherent flag
  // verilator lint_on UNUSEDSIGNAL
  bq_entry_t                reserve_entry_s0;
  logic                     pop_s0;

  // POINTERS AND COUNT
  // The depth is not a power of two, so both pointers wrap explicitly.
  assign pop_s0 = dev_bvalid && dev_bready;
  assign count_d = count_q + BQ_CNT_W'(aw_bq_reserve_s0) - BQ_CNT_W'(pop_s0);
  assign bq_aw_room_s0 = (count_d != ENTRIES);
  assign bq_aw_next_idx_q = wr_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (pop_s0) rd_ptr_q <= (rd_ptr_q == LAST_IDX) ? '0 : rd_ptr_q + 1'b1;
      if (aw_bq_reserve_s0) wr_ptr_q <= (wr_ptr_q == LAST_IDX) ? '0 : wr_ptr_q + 1'b1;
      if (aw_bq_reserve_s0 || pop_s0) count_q <= count_d;
    end
  end

  // ENTRY UPDATES
  // Reserve, decode, beat completion and retire always name different entries in one cycle,
  // because a burst is decoded after its reservation and has pieces only after its decode.
  always_comb begin
    reserve_entry_s0    = '0;
    reserve_entry_s0.id = aw_bq_id_s0;
    reserve_entry_s0.resp = RESP_OKAY;
  end

  always_comb begin
    for (int unsigned k = 0; k < BQ_DEPTH; k++) begin
      entry_d[k]     = entry_q[k];
      entry_en_s0[k] = 1'b0;
      nc_done_s0[k]  = 1'b0;

      if (aw_bq_reserve_s0 && (wr_ptr_q == BQ_IDX_W'(k))) begin
        entry_d[k]     = reserve_entry_s0;
        entry_en_s0[k] = 1'b1;
      end

      if (aw_bq_dec_valid_s0 && (aw_bq_dec_s0.bq == BQ_IDX_W'(k))) begin
        entry_d[k].resp       = aw_bq_dec_s0.resp;
        entry_d[k].coherent   = aw_bq_dec_s0.coherent;
        entry_d[k].decoded    = 1'b1;
        entry_d[k].beats_done = (aw_bq_dec_s0.resp == RESP_OKAY);
        entry_d[k].live       = (aw_bq_dec_s0.resp == RESP_OKAY) ? aw_bq_dec_s0.pieces : '0;
        entry_en_s0[k]        = 1'b1;
      end

      if (wc_bq_done_valid_s0 && (wc_bq_done_idx_s0 == BQ_IDX_W'(k))) begin
        entry_d[k].beats_done = 1'b1;
        entry_en_s0[k]        = 1'b1;
      end

      if (trk_ing_retire_valid_s0 && (trk_ing_retire_s0.bq == BQ_IDX_W'(k))) begin
        entry_d[k].live = entry_q[k].live - 1'b1;
        entry_d[k].err  = entry_q[k].err | trk_ing_retire_s0.err;
        entry_en_s0[k]  = 1'b1;
        nc_done_s0[k]   = !entry_q[k].coherent && (entry_q[k].live == ONE_PIECE);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int unsigned k = 0; k < BQ_DEPTH; k++) begin
        if (entry_en_s0[k]) entry_q[k] <= entry_d[k];
      end
    end
  end

  // The admission count is a cycle late here, which only holds a burst back a cycle longer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_aw_nc_done_q <= 1'b0;
    end else begin
      bq_aw_nc_done_q <= |nc_done_s0;
    end
  end

  // DEVICE B
  assign head_s0 = entry_q[rd_ptr_q];
  assign dev_bvalid = (count_q != '0) && head_s0.decoded && head_s0.beats_done &&
      (head_s0.live == '0);
  assign dev_bid = head_s0.id;
  assign dev_bresp = (head_s0.resp != RESP_OKAY) ? head_s0.resp
      : (head_s0.err ? RESP_SLVERR : RESP_OKAY);

endmodule
