// Device write responses and data beats: one B per AW in order per ID, beats consumed once, table per burst.
module hb_exactly_once_checker
  import hb_pkg::*;
  import hb_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [NUM_PORTS-1:0]               dev_awvalid,
    input logic          [NUM_PORTS-1:0]               dev_awready,
    input logic          [NUM_PORTS-1:0][AXI_ID_W-1:0] dev_awid,
    input logic          [NUM_PORTS-1:0][  ADDR_W-1:0] dev_awaddr,
    input logic          [NUM_PORTS-1:0][         7:0] dev_awlen,
    input logic          [NUM_PORTS-1:0][         2:0] dev_awsize,
    input logic          [NUM_PORTS-1:0][         1:0] dev_awburst,
    input logic          [NUM_PORTS-1:0]               dev_wvalid,
    input logic          [NUM_PORTS-1:0]               dev_wready,
    input logic          [NUM_PORTS-1:0]               dev_bvalid,
    input logic          [NUM_PORTS-1:0]               dev_bready,
    input logic          [NUM_PORTS-1:0][AXI_ID_W-1:0] dev_bid,
    input logic          [NUM_PORTS-1:0][         1:0] dev_bresp,
    input window_table_t                               reg_all_windows_q,
    input logic          [NUM_PORTS-1:0]               reg_all_port_enable_q,
    input logic          [NUM_PORTS-1:0]               ing_lb_piece_valid_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input piece_t        [NUM_PORTS-1:0]               ing_lb_piece_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [NUM_PORTS-1:0]               lb_ing_piece_ready_s0,
    input logic          [NUM_PORTS-1:0]               ing_reg_port_idle_s0,
    input logic          [NUM_PORTS-1:0]               trk_reg_port_busy_s0
);

  localparam int unsigned BEAT_W = 32;

  // SHADOW QUEUES
  class_e                                  expect_b_q      [NUM_PORTS][AXI_NUM_IDS] [$];
  burst_view_t                             expect_piece_q  [NUM_PORTS][          $];
  logic        [NUM_PORTS-1:0][BEAT_W-1:0] beats_in_q;
  logic        [NUM_PORTS-1:0][BEAT_W-1:0] beats_owed_q;
  logic        [NUM_PORTS-1:0]             settled_q;

  logic        [NUM_PORTS-1:0]             aw_fire_s0;
  logic        [NUM_PORTS-1:0]             b_fire_s0;
  logic        [NUM_PORTS-1:0]             piece_fire_s0;
  logic        [NUM_PORTS-1:0]             b_known_s0;
  logic        [NUM_PORTS-1:0]             b_class_ok_s0;
  logic        [NUM_PORTS-1:0]             piece_known_s0;
  logic        [NUM_PORTS-1:0]             piece_ok_s0;
  logic        [NUM_PORTS-1:0]             all_answered_s0;

  assign aw_fire_s0    = dev_awvalid & dev_awready;
  assign b_fire_s0     = dev_bvalid & dev_bready;
  assign piece_fire_s0 = ing_lb_piece_valid_q & lb_ing_piece_ready_s0;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      b_known_s0[p]    = expect_b_q[p][dev_bid[p]].size() != 0;
      b_class_ok_s0[p] = 1'b1;
      if (b_known_s0[p]) begin
        unique case (expect_b_q[p][dev_bid[p]][0])
          CLASS_GOOD:
          b_class_ok_s0[p] = (dev_bresp[p] == RESP_OKAY) || (dev_bresp[p] == RESP_SLVERR);
          CLASS_DECERR: b_class_ok_s0[p] = (dev_bresp[p] == RESP_DECERR);
          default: b_class_ok_s0[p] = (dev_bresp[p] == RESP_SLVERR);
        endcase
      end
      piece_known_s0[p] = expect_piece_q[p].size() != 0;
      piece_ok_s0[p]    = 1'b1;
      if (piece_known_s0[p]) begin
        piece_ok_s0[p] = (ing_lb_piece_q[p].id == expect_piece_q[p][0].id)
                      && (ing_lb_piece_q[p].window == expect_piece_q[p][0].window)
                      && (ing_lb_piece_q[p].coherent == expect_piece_q[p][0].coherent)
                      && (ing_lb_piece_q[p].strict == expect_piece_q[p][0].strict);
      end
      all_answered_s0[p] = 1'b1;
      for (int unsigned id = 0; id < AXI_NUM_IDS; id++) begin
        if (expect_b_q[p][id].size() != 0) all_answered_s0[p] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned id = 0; id < AXI_NUM_IDS; id++) expect_b_q[p][id].delete();
        expect_piece_q[p].delete();
      end
      beats_in_q   <= '0;
      beats_owed_q <= '0;
      settled_q    <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (b_fire_s0[p] && b_known_s0[p]) void'(expect_b_q[p][dev_bid[p]].pop_front());
        if (piece_fire_s0[p] && piece_known_s0[p] && ing_lb_piece_q[p].last) begin
          void'(expect_piece_q[p].pop_front());
        end
        if (aw_fire_s0[p]) begin
          burst_view_t view;
          class_e      burst_class;
          burst_class = classify(
            reg_all_windows_q,
            reg_all_port_enable_q[p],
            dev_awaddr[p],
            dev_awlen[p],
            dev_awsize[p],
            dev_awburst[p],
            p,
            view
          );
          view.id = dev_awid[p];
          expect_b_q[p][dev_awid[p]].push_back(burst_class);
          if (burst_class == CLASS_GOOD) expect_piece_q[p].push_back(view);
          beats_owed_q[p] <= beats_owed_q[p] + BEAT_W'(dev_awlen[p]) + 1'b1;
        end
        if (dev_wvalid[p] && dev_wready[p]) beats_in_q[p] <= beats_in_q[p] + 1'b1;
      end
      settled_q <= ing_reg_port_idle_s0 & ~trk_reg_port_busy_s0 & ~dev_bvalid;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    b_once_a :
    assert property (@(posedge clk) disable iff (!rst_n) dev_bvalid[p] |-> b_known_s0[p]);

    b_order_a :
    assert property (@(posedge clk) disable iff (!rst_n) b_fire_s0[p] |-> b_class_ok_s0[p]);

    b_lost_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settled_q[p] && ing_reg_port_idle_s0[p] && !trk_reg_port_busy_s0[p] && !dev_bvalid[p])
        |-> all_answered_s0[p]);

    epoch_table_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        piece_fire_s0[p] |-> (piece_known_s0[p] && piece_ok_s0[p]));

    // Beat counts stand in for the watched-beat proof, which needs a free data tag.
    // Beats ahead of their AW wait in the W buffer, so a settled port may hold some.
    beat_lost_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settled_q[p] && ing_reg_port_idle_s0[p]) |-> (beats_in_q[p] >= beats_owed_q[p]));

    beat_once_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        beats_in_q[p] <= beats_owed_q[p] + BEAT_W'(WBUF_DEPTH));
  end

endmodule

bind hb_iocb hb_exactly_once_checker u_hb_exactly_once_checker (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .dev_awvalid          (dev_awvalid),
    .dev_awready          (dev_awready),
    .dev_awid             (dev_awid),
    .dev_awaddr           (dev_awaddr),
    .dev_awlen            (dev_awlen),
    .dev_awsize           (dev_awsize),
    .dev_awburst          (dev_awburst),
    .dev_wvalid           (dev_wvalid),
    .dev_wready           (dev_wready),
    .dev_bvalid           (dev_bvalid),
    .dev_bready           (dev_bready),
    .dev_bid              (dev_bid),
    .dev_bresp            (dev_bresp),
    .reg_all_windows_q    (reg_all_windows_q),
    .reg_all_port_enable_q(reg_all_port_enable_q),
    .ing_lb_piece_valid_q (ing_lb_piece_valid_q),
    .ing_lb_piece_q       (ing_lb_piece_q),
    .lb_ing_piece_ready_s0(lb_ing_piece_ready_s0),
    .ing_reg_port_idle_s0 (ing_reg_port_idle_s0),
    .trk_reg_port_busy_s0 (trk_reg_port_busy_s0)
);
