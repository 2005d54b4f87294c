// Handshake, ordering and interlock checks for the read path.
module hb_read_path_checker
  import hb_pkg::*;
  import hb_rdp_pkg::*;
#(
    parameter int unsigned RD_SLOT_COUNT_W = $clog2(NUM_RD_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // DEVICE READ PORTS
    input logic [NUM_PORTS-1:0]               dev_arvalid,
    input logic [NUM_PORTS-1:0]               dev_arready,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] dev_arid,
    input logic [NUM_PORTS-1:0][         7:0] dev_arlen,
    input logic [NUM_PORTS-1:0]               dev_rvalid,
    input logic [NUM_PORTS-1:0]               dev_rready,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] dev_rid,
    input logic [NUM_PORTS-1:0]               dev_rlast,

    // ACE ENGINE SIDE
    input logic     ace_rready,
    input logic     rdp_ace_ar_valid_q,
    input rd_ar_t   rdp_ace_ar_q,
    input logic     ace_rdp_ar_ready_s0,
    input logic     ace_rdp_r_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    input rd_beat_t ace_rdp_r_q,          // data and response are not checked here
    input own_req_t lb_ace_own_q,
    input wr_req_t  lb_ace_wr_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic     lb_ace_own_valid_q,
    input logic     ace_lb_own_ready_s0,
    input logic     lb_ace_wr_valid_s0,
    input logic     ace_lb_wr_ready_s0,

    // LINE BUFFER SIDE
    input logic                           lb_trk_alloc_valid_s0,
    // verilator lint_off UNUSEDSIGNAL
    input trk_alloc_t                     lb_trk_alloc_s0,        // line and address only
    // verilator lint_on UNUSEDSIGNAL
    input line_addr_vec_t                 lb_rdp_line_addr_q,
    input logic           [NUM_LINES-1:0] rdp_lb_line_close_s0,

    // SLOT TABLE
    input logic                                   alloc_s0,
    input logic [   RD_SLOT_W-1:0]                free_slot_s0,
    input logic [NUM_RD_SLOTS-1:0]                slot_all_valid_q,
    input logic [NUM_RD_SLOTS-1:0]                slot_all_head_s0,
    input logic [NUM_RD_SLOTS-1:0]                slot_ace_busy_q,
    input logic [   NUM_PORTS-1:0]                out_slot_done_s0,
    input logic [   NUM_PORTS-1:0][RD_SLOT_W-1:0] out_slot_done_idx_s0,
    // verilator lint_off UNUSEDSIGNAL
    input rdp_piece_vec_t                         slot_all_piece_q,      // port only
    // verilator lint_on UNUSEDSIGNAL
    input logic [   NUM_PORTS-1:0][RD_SLOT_COUNT_W-1:0] port_slots_q
);

  localparam int unsigned ID_DEPTH = 32;
  localparam int unsigned PORT_SLOT_MAX = NUM_RD_SLOTS * 3 / 4;
  localparam int unsigned ID_PTR_W = $clog2(ID_DEPTH);

  // LIVE AFTER RESET
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  rready_independent_a :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ace_rready);

  // HANDSHAKES
  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rdp_ace_ar_valid_q && !ace_rdp_ar_ready_s0) |=> (rdp_ace_ar_valid_q && $stable(
      rdp_ace_ar_q
  )));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_r_stable
    r_stable_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dev_rvalid[p] && !dev_rready[p]) |=> (dev_rvalid[p] && $stable(
        dev_rid[p]
    ) && $stable(
        dev_rlast[p]
    )));
  end

  // PER-ID ORDER ON EACH DEVICE PORT
  // A shadow queue of burst lengths per port and ID, filled at the device AR.
  // Every R beat must belong to the oldest burst of its ID, and RLAST must
  // fall on that burst's last beat.
  logic [NUM_PORTS-1:0][AXI_NUM_IDS-1:0][ID_DEPTH-1:0][7:0] len_q;
  logic [NUM_PORTS-1:0][AXI_NUM_IDS-1:0][ID_PTR_W-1:0]      head_q;
  logic [NUM_PORTS-1:0][AXI_NUM_IDS-1:0][ID_PTR_W-1:0]      tail_q;
  logic [NUM_PORTS-1:0][AXI_NUM_IDS-1:0][  ID_PTR_W:0]      count_q;
  logic [NUM_PORTS-1:0][AXI_NUM_IDS-1:0][         7:0]      beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      beat_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic push;
        logic pop;
        push = dev_arvalid[p] && dev_arready[p];
        pop  = dev_rvalid[p] && dev_rready[p] && dev_rlast[p];
        if (push) begin
          len_q[p][dev_arid[p]][tail_q[p][dev_arid[p]]] <= dev_arlen[p];
          tail_q[p][dev_arid[p]] <= tail_q[p][dev_arid[p]] + 1'b1;
        end
        if (dev_rvalid[p] && dev_rready[p]) begin
          beat_q[p][dev_rid[p]] <= dev_rlast[p] ? 8'd0 : beat_q[p][dev_rid[p]] + 1'b1;
        end
        if (pop) head_q[p][dev_rid[p]] <= head_q[p][dev_rid[p]] + 1'b1;
        for (int id = 0; id < AXI_NUM_IDS; id++) begin
          logic push_id;
          logic pop_id;
          push_id = push && (dev_arid[p] == AXI_ID_W'(id));
          pop_id  = pop && (dev_rid[p] == AXI_ID_W'(id));
          if (push_id && !pop_id) count_q[p][id] <= count_q[p][id] + 1'b1;
          if (pop_id && !push_id) count_q[p][id] <= count_q[p][id] - 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_order
    logic [7:0] head_len;
    logic       known;

    assign head_len = len_q[p][dev_rid[p]][head_q[p][dev_rid[p]]];
    assign known    = (count_q[p][dev_rid[p]] != '0);

    r_known_id_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dev_rvalid[p] && dev_rready[p]) |-> known);

    rlast_on_head_burst_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dev_rvalid[p] && dev_rready[p] && known) |->
        (dev_rlast[p] == (beat_q[p][dev_rid[p]] == head_len)));

    shadow_room_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dev_arvalid[p] && dev_arready[p]) |-> (32'(count_q[p][dev_arid[p]]) < ID_DEPTH));
  end

  // SLOTS
  slot_free_at_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_s0 |-> !slot_all_valid_q[free_slot_s0]);

  beat_for_open_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_rdp_r_valid_q |-> slot_ace_busy_q[ace_rdp_r_q.slot]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_done
    // A slot leaves only as the head of its ID and after all its ACE beats.
    done_from_head_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_slot_done_s0[p] |-> (slot_all_valid_q[out_slot_done_idx_s0[p]]
        && slot_all_head_s0[out_slot_done_idx_s0[p]]
        && !(slot_ace_busy_q[out_slot_done_idx_s0[p]]
        && !(ace_rdp_r_valid_q && ace_rdp_r_q.last
        && (ace_rdp_r_q.slot == out_slot_done_idx_s0[p])))));
  end

  // OPEN READ LINES
  // Kept from the read path to engine handshake until the last R beat, from
  // the interface only.
  logic [NUM_RD_SLOTS-1:0]                  open_q;
  logic [NUM_RD_SLOTS-1:0][LINE_ADDR_W-1:0] open_line_q;
  logic                                     own_clash;
  logic                                     wr_clash;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      open_line_q <= '0;
    end else begin
      if (ace_rdp_r_valid_q && ace_rdp_r_q.last) open_q[ace_rdp_r_q.slot] <= 1'b0;
      if (rdp_ace_ar_valid_q && ace_rdp_ar_ready_s0) begin
        open_q[rdp_ace_ar_q.slot]      <= 1'b1;
        open_line_q[rdp_ace_ar_q.slot] <= rdp_ace_ar_q.addr[ADDR_W-1:LINE_OFS_W];
      end
    end
  end

  always_comb begin
    own_clash = 1'b0;
    wr_clash  = 1'b0;
    for (int s = 0; s < NUM_RD_SLOTS; s++) begin
      if (open_q[s] && (open_line_q[s] == lb_ace_own_q.line_addr)) own_clash = 1'b1;
      if (open_q[s] && (open_line_q[s] == lb_ace_wr_q.line_addr)) wr_clash = 1'b1;
    end
  end

  no_own_request_under_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_own_valid_q && ace_lb_own_ready_s0) |-> !own_clash);

  no_writeback_under_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0 && (lb_ace_wr_q.op != WR_WRITE_NO_SNOOP))
      |-> !wr_clash);

  // CLOSED LINES
  // From the cycle after a read finds a line held, no piece of that address
  // is placed in it.
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_close
    closed_to_pieces_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        rdp_lb_line_close_s0[l] ##1 (lb_trk_alloc_valid_s0
        && (lb_trk_alloc_s0.line == LINE_IDX_W'(l)))
        |-> (lb_trk_alloc_s0.piece.line_addr != $past(
        lb_rdp_line_addr_q[l]
    )));
  end

  // SLOTS PER PORT
  // Each port holds at most three quarters of the slots, and its count is
  // the number of valid slots of that port.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_slots
    logic [RD_SLOT_COUNT_W-1:0] held_s0;

    always_comb begin
      held_s0 = '0;
      for (int unsigned s = 0; s < NUM_RD_SLOTS; s++) begin
        if (slot_all_valid_q[s] && (slot_all_piece_q[s].port == PORT_IDX_W'(p))) begin
          held_s0 = held_s0 + 1'b1;
        end
      end
    end

    port_slots_count_a :
    assert property (@(posedge clk) disable iff (!rst_n) port_slots_q[p] == held_s0);

    port_slots_limit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_s0 <= RD_SLOT_COUNT_W'(PORT_SLOT_MAX));

    port_slots_full_c :
    cover property (@(posedge clk) disable iff (!rst_n)
        held_s0 == RD_SLOT_COUNT_W'(PORT_SLOT_MAX));
  end

  // COVERAGE
  read_waits_c :
  cover property (@(posedge clk) disable iff (!rst_n) rdp_lb_line_close_s0 != '0);

  own_held_by_read_c :
  cover property (@(posedge clk) disable iff (!rst_n) lb_ace_own_valid_q && own_clash);

endmodule

bind hb_iocb hb_read_path_checker u_hb_read_path_checker (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .dev_arvalid          (dev_arvalid),
    .dev_arready          (dev_arready),
    .dev_arid             (dev_arid),
    .dev_arlen            (dev_arlen),
    .dev_rvalid           (dev_rvalid),
    .dev_rready           (dev_rready),
    .dev_rid              (dev_rid),
    .dev_rlast            (dev_rlast),
    .ace_rready           (ace_rready),
    .rdp_ace_ar_valid_q   (rdp_ace_ar_valid_q),
    .rdp_ace_ar_q         (rdp_ace_ar_q),
    .ace_rdp_ar_ready_s0  (ace_rdp_ar_ready_s0),
    .ace_rdp_r_valid_q    (ace_rdp_r_valid_q),
    .ace_rdp_r_q          (ace_rdp_r_q),
    .lb_ace_own_q         (lb_ace_own_q),
    .lb_ace_wr_q          (lb_ace_wr_q),
    .lb_ace_own_valid_q   (lb_ace_own_valid_q),
    .ace_lb_own_ready_s0  (ace_lb_own_ready_s0),
    .lb_ace_wr_valid_s0   (lb_ace_wr_valid_s0),
    .ace_lb_wr_ready_s0   (ace_lb_wr_ready_s0),
    .lb_trk_alloc_valid_s0(lb_trk_alloc_valid_s0),
    .lb_trk_alloc_s0      (lb_trk_alloc_s0),
    .lb_rdp_line_addr_q   (lb_rdp_line_addr_q),
    .rdp_lb_line_close_s0 (rdp_lb_line_close_s0),
    .alloc_s0             (u_read_path.alloc_s0),
    .free_slot_s0         (u_read_path.free_slot_s0),
    .slot_all_valid_q     (u_read_path.slot_all_valid_q),
    .slot_all_head_s0     (u_read_path.slot_all_head_s0),
    .slot_ace_busy_q      (u_read_path.slot_ace_busy_q),
    .out_slot_done_s0     (u_read_path.out_slot_done_s0),
    .out_slot_done_idx_s0 (u_read_path.out_slot_done_idx_s0),
    .slot_all_piece_q     (u_read_path.slot_all_piece_q),
    .port_slots_q         (u_read_path.port_slots_q)
);
