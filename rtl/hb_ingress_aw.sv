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

    // TRACKER B FOR PER-ID ORDER
    input logic                trk_aw_b_valid_s0,
    input logic [AXI_ID_W-1:0] trk_aw_b_id_s0,
    input logic                trk_aw_nc_retire_s0,

    // STATUS
    output logic                         aw_port_dec_full_q,
    output logic signed [OWED_CNT_W-1:0] aw_port_owed_q,
    output err_event_t                   aw_port_err_s0
);

  localparam logic signed [OWED_CNT_W:0] OWED_LIMIT = (OWED_CNT_W + 1)'(OWED_BEATS_MAX);

  ax_req_t                          dec_req_q;
  ax_req_t                          dev_req_s0;
  ax_dec_t                          dec_s0;
  logic                             dec_err_s0;
  logic                             dec_leave_s0;
  logic                             dec_full_d;
  logic                             aw_accept_s0;
  logic                             aw_ready_q;
  logic                             aw_ready_d;
  logic                             len_known_s0;
  logic signed [    OWED_CNT_W-1:0] owed_d;
  logic signed [      OWED_CNT_W:0] owed_ext_s0;
  logic signed [      OWED_CNT_W:0] owed_with_next_s0;
  logic        [       BEATS_W-1:0] accept_beats_s0;
  logic        [       BEATS_W-1:0] next_beats_s0;
  logic        [ OUTSTANDING_W-1:0] outstanding_q        [AXI_NUM_IDS];
  logic                             outstanding_clear_s0;
  logic        [BURST_PIECES_W-1:0] nc_count_q;
  logic                             nc_room_s0;
  logic                             nc_take_s0;

  // DECODE
  hb_ingress_decode #(
      .PORT(PORT)
  ) u_decode (
      .req_s0       (dec_req_q),
      .windows_q    (reg_all_windows_q),
      .port_enable_q(reg_all_port_enable_q),
      .dec_s0       (dec_s0)
  );

  // NON-COHERENT PIECES IN FLIGHT
  // Every non-coherent write of a strict stream waits for the B of the one
  // before it, so the decode stage holds a burst that would put more than
  // NC_PIECES_MAX pieces in flight. That keeps a drain within its budget.
  assign nc_room_s0 = dec_s0.coherent || (nc_count_q == '0) ||
      ((nc_count_q + dec_s0.pieces) <= BURST_PIECES_W'(NC_PIECES_MAX));
  assign nc_take_s0 = aw_pg_push_s0 && !dec_s0.coherent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nc_count_q <= '0;
    end else if (nc_take_s0 || trk_aw_nc_retire_s0) begin
      nc_count_q <= nc_count_q + (nc_take_s0 ? dec_s0.pieces : '0)
          - BURST_PIECES_W'(trk_aw_nc_retire_s0);
    end
  end

  // An error burst has no tracker entry, so it leaves only once every older normal burst
  // of its ID has its B, to keep B in per-ID order.
  assign dec_err_s0 = (dec_s0.resp != RESP_OKAY);
  assign outstanding_clear_s0 = (outstanding_q[dec_req_q.id] == '0);
  assign dec_leave_s0 = aw_port_dec_full_q && wc_aw_room_s0 &&
      (dec_err_s0 ? outstanding_clear_s0 : (pg_aw_room_s0 && nc_room_s0));
  assign aw_wc_push_s0 = dec_leave_s0;
  assign aw_pg_push_s0 = dec_leave_s0 && !dec_err_s0;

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
  assign dev_awready  = aw_ready_q && !reg_ing_quiesce_q;
  assign aw_accept_s0 = dev_awvalid && dev_awready;
  assign dec_full_d   = (aw_port_dec_full_q && !dec_leave_s0) || aw_accept_s0;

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
    end else begin
      aw_port_dec_full_q <= dec_full_d;
      if (aw_accept_s0) dec_req_q <= dev_req_s0;
    end
  end

  // OWED W BEATS
  // AWLEN of a waiting AW is held by the device, so the ready flop can test it one cycle
  // ahead. An AW not yet seen is accepted only when no beat is owed.
  assign accept_beats_s0 = aw_accept_s0 ? ({1'b0, dev_awlen} + 9'd1) : '0;
  assign next_beats_s0 = {1'b0, dev_awlen} + 9'd1;
  assign owed_d = aw_port_owed_q + $signed(
      {1'b0, accept_beats_s0}
  ) - $signed(
      {{(OWED_CNT_W - 1) {1'b0}}, wc_aw_beat_in_s0}
  );
  assign owed_ext_s0 = $signed({owed_d[OWED_CNT_W-1], owed_d});
  assign owed_with_next_s0 = owed_ext_s0 + $signed({2'b00, next_beats_s0});
  assign len_known_s0 = dev_awvalid && !aw_accept_s0;
  assign aw_ready_d = !dec_full_d &&
      ((owed_d <= 0) || (len_known_s0 && (owed_with_next_s0 <= OWED_LIMIT)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_port_owed_q <= '0;
      aw_ready_q     <= 1'b0;
    end else begin
      aw_port_owed_q <= owed_d;
      aw_ready_q     <= aw_ready_d;
    end
  end

  // PER-ID OUTSTANDING NORMAL BURSTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < AXI_NUM_IDS; i++) outstanding_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < AXI_NUM_IDS; i++) begin
        if (aw_pg_push_s0 && (dec_req_q.id == AXI_ID_W'(i))) begin
          if (!(trk_aw_b_valid_s0 && (trk_aw_b_id_s0 == AXI_ID_W'(i))))
            outstanding_q[i] <= outstanding_q[i] + 1'b1;
        end else if (trk_aw_b_valid_s0 && (trk_aw_b_id_s0 == AXI_ID_W'(i))) begin
          outstanding_q[i] <= outstanding_q[i] - 1'b1;
        end
      end
    end
  end

endmodule
