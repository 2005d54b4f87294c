// Device ingress of one AXI4 port.

module hb_ingress_port
  import hb_pkg::*;
  import hb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // DEVICE PORT
    input  logic                  dev_awvalid,
    output logic                  dev_awready,
    input  logic [  AXI_ID_W-1:0] dev_awid,
    input  logic [    ADDR_W-1:0] dev_awaddr,
    input  logic [           7:0] dev_awlen,
    input  logic [           2:0] dev_awsize,
    input  logic [           1:0] dev_awburst,
    input  logic                  dev_wvalid,
    output logic                  dev_wready,
    input  logic [AXI_DATA_W-1:0] dev_wdata,
    input  logic [AXI_STRB_W-1:0] dev_wstrb,
    input  logic                  dev_wlast,
    output logic                  dev_bvalid,
    input  logic                  dev_bready,
    output logic [  AXI_ID_W-1:0] dev_bid,
    output logic [           1:0] dev_bresp,
    input  logic                  dev_arvalid,
    output logic                  dev_arready,
    input  logic [  AXI_ID_W-1:0] dev_arid,
    input  logic [    ADDR_W-1:0] dev_araddr,
    input  logic [           7:0] dev_arlen,
    input  logic [           2:0] dev_arsize,
    input  logic [           1:0] dev_arburst,

    // CONFIGURATION
    input window_table_t reg_all_windows_q,
    input logic          reg_all_port_enable_q,
    input logic          reg_ing_quiesce_q,

    // PIECES AND PLACEMENT
    output logic   ing_lb_piece_valid_q,
    output piece_t ing_lb_piece_q,
    input  logic   lb_ing_piece_ready_s0,
    input  place_t lb_ing_place_s0,

    // DEVICE DATA WORDS
    output logic      ing_lb_word_valid_q,
    output dev_word_t ing_lb_word_q,
    input  logic      lb_ing_word_ready_s0,

    // PIECE RETIRES
    input logic          trk_ing_retire_valid_s0,
    input piece_retire_t trk_ing_retire_s0,

    // READ REQUESTS
    output logic    ing_rdp_req_valid_q,
    output rd_req_t ing_rdp_req_q,
    input  logic    rdp_ing_req_ready_s0,

    // STATUS
    output logic       ing_reg_port_idle_s0,
    output err_event_t ing_reg_err_q,
    output err_count_t ing_reg_err_count_q    // events behind the record
);

  localparam int unsigned BURST_CNT_W = $clog2(BURST_FIFO_DEPTH + 1);
  localparam int unsigned PLACE_CNT_W = $clog2(PLACE_FIFO_DEPTH + 1);

  // AW TO BURST QUEUES
  burst_t                        aw_all_burst_s0;
  logic                          aw_pg_push_s0;
  logic                          aw_wc_push_s0;
  logic                          pg_aw_room_s0;
  logic                          wc_aw_room_s0;
  logic                          aw_dec_full_q;
  logic signed [ OWED_CNT_W-1:0] aw_owed_q;
  err_event_t                    aw_err_s0;

  // B ENTRIES
  logic                          aw_bq_reserve_s0;
  logic        [   BQ_IDX_W-1:0] bq_aw_next_idx_q;
  logic                          bq_aw_room_s0;
  logic                          aw_bq_dec_valid_s0;
  bq_decode_t                    aw_bq_dec_s0;
  logic                          bq_aw_nc_done_q;

  // PIECE GENERATOR
  logic                          pg_head_valid_s0;
  burst_t                        pg_head_burst_s0;
  logic                          pg_pop_s0;
  logic                          pg_busy_s0;

  // W PATH
  logic                          wc_head_valid_s0;
  burst_t                        wc_head_burst_s0;
  logic                          wc_pop_s0;
  logic                          pq_head_valid_s0;
  place_t                        pq_head_place_s0;
  logic                          pq_pop_s0;
  logic                          pq_push_s0;
  logic                          wc_beat_in_s0;
  logic                          wc_beat_done_s0;
  logic                          wc_bq_done_valid_s0;
  logic        [   BQ_IDX_W-1:0] wc_bq_done_idx_s0;
  logic                          wc_busy_s0;
  err_event_t                    wc_err_s0;

  // READS
  logic                          ar_busy_s0;
  err_event_t                    ar_err_s0;

  // QUEUE COUNTS
  logic        [BURST_CNT_W-1:0] pg_fifo_count_q;
  logic        [BURST_CNT_W-1:0] wc_fifo_count_q;
  logic        [PLACE_CNT_W-1:0] pq_count_q;
  // verilator lint_off UNUSEDSIGNAL
  logic                          pq_in_ready_s0;  // the offer cap guarantees room
  // verilator lint_on UNUSEDSIGNAL

  // ADDRESS WRITE
  hb_ingress_aw #(
      .PORT(PORT)
  ) u_aw (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dev_awvalid          (dev_awvalid),
      .dev_awready          (dev_awready),
      .dev_awid             (dev_awid),
      .dev_awaddr           (dev_awaddr),
      .dev_awlen            (dev_awlen),
      .dev_awsize           (dev_awsize),
      .dev_awburst          (dev_awburst),
      .reg_all_windows_q    (reg_all_windows_q),
      .reg_all_port_enable_q(reg_all_port_enable_q),
      .reg_ing_quiesce_q    (reg_ing_quiesce_q),
      .wc_aw_beat_in_s0     (wc_beat_in_s0),
      .aw_pg_push_s0        (aw_pg_push_s0),
      .pg_aw_room_s0        (pg_aw_room_s0),
      .aw_wc_push_s0        (aw_wc_push_s0),
      .wc_aw_room_s0        (wc_aw_room_s0),
      .aw_all_burst_s0      (aw_all_burst_s0),
      .aw_bq_reserve_s0     (aw_bq_reserve_s0),
      .bq_aw_next_idx_q     (bq_aw_next_idx_q),
      .bq_aw_room_s0        (bq_aw_room_s0),
      .aw_bq_dec_valid_s0   (aw_bq_dec_valid_s0),
      .aw_bq_dec_s0         (aw_bq_dec_s0),
      .bq_aw_nc_done_q      (bq_aw_nc_done_q),
      .aw_port_dec_full_q   (aw_dec_full_q),
      .aw_port_owed_q       (aw_owed_q),
      .aw_port_err_s0       (aw_err_s0)
  );

  // BURST QUEUES
  hb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_FIFO_DEPTH)
  ) u_pg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_pg_push_s0),
      .in_ready (pg_aw_room_s0),
      .in_data  (aw_all_burst_s0),
      .out_valid(pg_head_valid_s0),
      .out_ready(pg_pop_s0),
      .out_data (pg_head_burst_s0),
      .count_q  (pg_fifo_count_q)
  );

  hb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_FIFO_DEPTH)
  ) u_wc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_wc_push_s0),
      .in_ready (wc_aw_room_s0),
      .in_data  (aw_all_burst_s0),
      .out_valid(wc_head_valid_s0),
      .out_ready(wc_pop_s0),
      .out_data (wc_head_burst_s0),
      .count_q  (wc_fifo_count_q)
  );

  // PIECES
  hb_ingress_piece u_piece (
      .clk                  (clk),
      .rst_n                (rst_n),
      .aw_pg_valid_s0       (pg_head_valid_s0),
      .aw_pg_burst_s0       (pg_head_burst_s0),
      .pg_aw_pop_s0         (pg_pop_s0),
      .ing_lb_piece_valid_q (ing_lb_piece_valid_q),
      .ing_lb_piece_q       (ing_lb_piece_q),
      .lb_ing_piece_ready_s0(lb_ing_piece_ready_s0),
      .wc_pg_beat_done_s0   (wc_beat_done_s0),
      .pg_port_busy_s0      (pg_busy_s0)
  );

  // PLACEMENT QUEUE
  // The offer cap keeps at most 16 placed pieces waiting for data, so a push always finds room.
  assign pq_push_s0 = ing_lb_piece_valid_q && lb_ing_piece_ready_s0;

  hb_fifo #(
      .WIDTH($bits(place_t)),
      .DEPTH(PLACE_FIFO_DEPTH)
  ) u_place_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pq_push_s0),
      .in_ready (pq_in_ready_s0),
      .in_data  (lb_ing_place_s0),
      .out_valid(pq_head_valid_s0),
      .out_ready(pq_pop_s0),
      .out_data (pq_head_place_s0),
      .count_q  (pq_count_q)
  );

  // W PATH
  hb_ingress_wpath #(
      .PORT(PORT)
  ) u_wpath (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dev_wvalid          (dev_wvalid),
      .dev_wready          (dev_wready),
      .dev_wdata           (dev_wdata),
      .dev_wstrb           (dev_wstrb),
      .dev_wlast           (dev_wlast),
      .aw_wc_valid_s0      (wc_head_valid_s0),
      .aw_wc_burst_s0      (wc_head_burst_s0),
      .wc_aw_pop_s0        (wc_pop_s0),
      .pq_wc_valid_s0      (pq_head_valid_s0),
      .pq_wc_place_s0      (pq_head_place_s0),
      .wc_pq_pop_s0        (pq_pop_s0),
      .ing_lb_word_valid_q (ing_lb_word_valid_q),
      .ing_lb_word_q       (ing_lb_word_q),
      .lb_ing_word_ready_s0(lb_ing_word_ready_s0),
      .wc_bq_done_valid_s0 (wc_bq_done_valid_s0),
      .wc_bq_done_idx_s0   (wc_bq_done_idx_s0),
      .wc_aw_beat_in_s0    (wc_beat_in_s0),
      .wc_pg_beat_done_s0  (wc_beat_done_s0),
      .wc_port_busy_s0     (wc_busy_s0),
      .wc_port_err_s0      (wc_err_s0)
  );

  // B ENTRIES
  hb_ingress_bq u_bq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .aw_bq_reserve_s0       (aw_bq_reserve_s0),
      .aw_bq_id_s0            (dev_awid),
      .bq_aw_next_idx_q       (bq_aw_next_idx_q),
      .bq_aw_room_s0          (bq_aw_room_s0),
      .aw_bq_dec_valid_s0     (aw_bq_dec_valid_s0),
      .aw_bq_dec_s0           (aw_bq_dec_s0),
      .wc_bq_done_valid_s0    (wc_bq_done_valid_s0),
      .wc_bq_done_idx_s0      (wc_bq_done_idx_s0),
      .trk_ing_retire_valid_s0(trk_ing_retire_valid_s0),
      .trk_ing_retire_s0      (trk_ing_retire_s0),
      .bq_aw_nc_done_q        (bq_aw_nc_done_q),
      .dev_bvalid             (dev_bvalid),
      .dev_bready             (dev_bready),
      .dev_bid                (dev_bid),
      .dev_bresp              (dev_bresp)
  );

  // ADDRESS READ
  hb_ingress_ar #(
      .PORT(PORT)
  ) u_ar (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dev_arvalid          (dev_arvalid),
      .dev_arready          (dev_arready),
      .dev_arid             (dev_arid),
      .dev_araddr           (dev_araddr),
      .dev_arlen            (dev_arlen),
      .dev_arsize           (dev_arsize),
      .dev_arburst          (dev_arburst),
      .reg_all_windows_q    (reg_all_windows_q),
      .reg_all_port_enable_q(reg_all_port_enable_q),
      .reg_ing_quiesce_q    (reg_ing_quiesce_q),
      .ing_rdp_req_valid_q  (ing_rdp_req_valid_q),
      .ing_rdp_req_q        (ing_rdp_req_q),
      .rdp_ing_req_ready_s0 (rdp_ing_req_ready_s0),
      .ar_port_busy_s0      (ar_busy_s0),
      .ar_port_err_s0       (ar_err_s0)
  );

  // ERROR LOG
  logic err_en_s0;

  assign err_en_s0 = wc_err_s0.valid || aw_err_s0.valid || ar_err_s0.valid || ing_reg_err_q.valid;

  // One record per cycle leaves the port, with W path events first. The
  // count carries every event of the cycle, so a discarded record is still
  // counted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_reg_err_q <= '0;
    end else if (err_en_s0) begin
      if (wc_err_s0.valid) ing_reg_err_q <= wc_err_s0;
      else if (aw_err_s0.valid) ing_reg_err_q <= aw_err_s0;
      else ing_reg_err_q <= ar_err_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_reg_err_count_q <= '0;
    end else if (err_en_s0) begin
      ing_reg_err_count_q <= ERR_INC_W'(wc_err_s0.valid) + ERR_INC_W'(aw_err_s0.valid) +
          ERR_INC_W'(ar_err_s0.valid);
    end
  end

  // IDLE
  assign ing_reg_port_idle_s0 = !aw_dec_full_q && (aw_owed_q <= 0) && (pg_fifo_count_q == '0) &&
      !pg_busy_s0 && (wc_fifo_count_q == '0) && !wc_busy_s0 && (pq_count_q == '0) && !ar_busy_s0;

endmodule
