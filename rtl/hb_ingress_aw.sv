// Write address acceptance, decode stage and owed W beat accounting of one port.
module hb_ingress_aw
  import hb_pkg::*;
  import hb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // DEVICE AW
    input  logic                dev_awvalid,
    output logic                dev_awready,
    input  logic [AXI_ID_W-1:0] dev_awid,
    input  logic [  ADDR_W-1:0] dev_awaddr,
    input  logic [         7:0] dev_awlen,
    input  logic [         2:0] dev_awsize,
    input  logic [         1:0] dev_awburst,

    // CONFIGURATION
    input window_table_t reg_all_windows_q,
    input logic          reg_all_port_enable_q,
    input logic          reg_ing_quiesce_q,

    // W BEATS RECEIVED
    input logic wc_aw_beat_in_s0,

    // BURST QUEUES
    output logic   aw_pg_push_s0,
    input  logic   pg_aw_room_s0,
    output logic   aw_wc_push_s0,
    input  logic   wc_aw_room_s0,
    output burst_t aw_all_burst_s0,

    // B ENTRIES
    output logic                      aw_bq_reserve_s0,
    input  logic       [BQ_IDX_W-1:0] bq_aw_next_idx_q,
    input  logic                      bq_aw_room_s0,
    output logic                      aw_bq_dec_valid_s0,
    output bq_decode_t                aw_bq_dec_s0,
    input  logic                      bq_aw_nc_done_q,

    // STATUS
    output logic                         aw_port_dec_full_q,
    output logic signed [OWED_CNT_W-1:0] aw_port_owed_q,
    output err_event_t                   aw_port_err_s0
);

  localparam logic signed [OWED_CNT_W:0] OWED_LIMIT = (OWED_CNT_W + 1)'(OWED_BEATS_MAX);

  ax_req_t                      dec_req_q;
  logic        [  BQ_IDX_W-1:0] dec_bq_q;
  ax_req_t                      dev_req_s0;
  ax_dec_t                      dec_s0;
  logic                         dec_err_s0;
  logic                         dec_leave_s0;
  logic                         dec_full_d;
  logic                         aw_accept_s0;
  logic                         aw_ready_q;
  logic                         aw_ready_d;
  logic                         len_known_s0;
  logic signed [OWED_CNT_W-1:0] owed_d;
  logic                         owed_en_s0;
  logic signed [  OWED_CNT_W:0] owed_ext_s0;
  logic signed [  OWED_CNT_W:0] owed_with_next_s0;
  logic        [   BEATS_W-1:0] accept_beats_s0;
  logic        [   BEATS_W-1:0] next_beats_s0;
  logic        [  NC_CNT_W-1:0] nc_count_q;
  logic        [  NC_CNT_W-1:0] nc_count_d;
  logic                         nc_take_s0;

  // DECODE
  hb_ingress_decode #(
      .PORT(PORT)
  ) u_decode (
      .req_s0       (dec_req_q),
      .windows_q    (reg_all_windows_q),
      .port_enable_q(reg_all_port_enable_q),
      .dec_s0       (dec_s0)
  );

  // NON-COHERENT BURSTS ADMITTED
  // A burst counts from the cycle it leaves decode until its last piece retires. The burst in
  // decode counts as well, so no AW is accepted while the count is at the limit, because the
  // next burst may turn out non-coherent. Decode therefore never holds a non-coherent burst back.
  assign nc_take_s0 = aw_pg_push_s0 && !dec_s0.coherent;
  assign nc_count_d = nc_count_q + NC_CNT_W'(nc_take_s0) - NC_CNT_W'(bq_aw_nc_done_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nc_count_q <= '0;
    end else if (nc_take_s0 || bq_aw_nc_done_q) begin
      nc_count_q <= nc_count_d;
    end
  end

  // DECODE LEAVES
  // Bs leave in acceptance order, so an error burst leaves decode without waiting for its ID.
  assign dec_err_s0 = (dec_s0.resp != RESP_OKAY);
  assign dec_leave_s0 = aw_port_dec_full_q && wc_aw_room_s0 && (dec_err_s0 || pg_aw_room_s0);
  assign aw_wc_push_s0 = dec_leave_s0;
  assign aw_pg_push_s0 = dec_leave_s0 && !dec_err_s0;
  assign aw_bq_dec_valid_s0 = dec_leave_s0;

  always_comb begin
    aw_bq_dec_s0.bq       = dec_bq_q;
    aw_bq_dec_s0.resp     = dec_s0.resp;
    aw_bq_dec_s0.coherent = dec_s0.coherent;
    aw_bq_dec_s0.pieces   = dec_s0.pieces;
  end

  always_comb begin
    aw_all_burst_s0.id        = dec_req_q.id;
    aw_all_burst_s0.addr      = dec_s0.start_addr;
    aw_all_burst_s0.len       = dec_req_q.len;
    aw_all_burst_s0.size      = dec_req_q.size;
    aw_all_burst_s0.wrap      = dec_s0.wrap;
    aw_all_burst_s0.wrap_mask = dec_s0.wrap_mask;
    aw_all_burst_s0.resp      = dec_s0.resp;
    aw_all_burst_s0.strict    = dec_s0.strict;
    aw_all_burst_s0.coherent  = dec_s0.coherent;
    aw_all_burst_s0.window    = dec_s0.window;
    aw_all_burst_s0.bq        = dec_bq_q;
  end

  // ERROR EVENT
  always_comb begin
    aw_port_err_s0       = '0;
    aw_port_err_s0.valid = dec_leave_s0 && dec_err_s0;
    aw_port_err_s0.code  = dec_s0.code;
    aw_port_err_s0.port  = PORT_IDX_W'(PORT);
    aw_port_err_s0.id    = dec_req_q.id;
    aw_port_err_s0.addr  = dec_req_q.addr;
  end

  // ACCEPT
  assign dev_awready = aw_ready_q && !reg_ing_quiesce_q;
  assign aw_accept_s0 = dev_awvalid && dev_awready;
  assign aw_bq_reserve_s0 = aw_accept_s0;
  assign dec_full_d = (aw_port_dec_full_q && !dec_leave_s0) || aw_accept_s0;

  always_comb begin
    dev_req_s0.id    = dev_awid;
    dev_req_s0.addr  = dev_awaddr;
    dev_req_s0.len   = dev_awlen;
    dev_req_s0.size  = dev_awsize;
    dev_req_s0.burst = axi_burst_e'(dev_awburst);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_port_dec_full_q <= 1'b0;
      dec_req_q          <= '0;
      dec_bq_q           <= '0;
    end else begin
      aw_port_dec_full_q <= dec_full_d;
      if (aw_accept_s0) begin
        dec_req_q <= dev_req_s0;
        dec_bq_q  <= bq_aw_next_idx_q;
      end
    end
  end

  // OWED W BEATS, B ENTRIES AND READY
  // AWLEN of a waiting AW is held by the device, so the ready flop can test it one cycle
  // ahead. An AW not yet seen is accepted only when no beat is owed. The ready flop sees the
  // B entry and admission counts of the next cycle, and decode is empty in that cycle.
  assign accept_beats_s0 = aw_accept_s0 ? (BEATS_W'(dev_awlen) + BEATS_W'(1)) : '0;
  assign next_beats_s0 = BEATS_W'(dev_awlen) + BEATS_W'(1);
  assign owed_d = aw_port_owed_q + $signed(
      {1'b0, accept_beats_s0}
  ) - $signed(
      {{(OWED_CNT_W - 1) {1'b0}}, wc_aw_beat_in_s0}
  );
  assign owed_ext_s0 = $signed({owed_d[OWED_CNT_W-1], owed_d});
  assign owed_with_next_s0 = owed_ext_s0 + $signed({2'b00, next_beats_s0});
  assign len_known_s0 = dev_awvalid && !aw_accept_s0;
  assign aw_ready_d = !dec_full_d && bq_aw_room_s0 && (nc_count_d < NC_CNT_W'(NC_BURSTS_MAX)) &&
      ((owed_d <= 0) || (len_known_s0 && (owed_with_next_s0 <= OWED_LIMIT)));

  assign owed_en_s0 = aw_accept_s0 || wc_aw_beat_in_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_port_owed_q <= '0;
      aw_ready_q     <= 1'b0;
    end else begin
      if (owed_en_s0) aw_port_owed_q <= owed_d;
      aw_ready_q <= aw_ready_d;
    end
  end

endmodule
