// Line ownership checks: one owner per address, WriteBack and Evict only from a granted line.
module hb_ownership_checker
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            lb_ace_own_valid_q,
    // Only some fields of the request, fill and tag structs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input own_req_t                        lb_ace_own_q,
    input logic                            ace_lb_own_ready_s0,
    input logic                            ace_lb_fill_valid_q,
    input fill_t                           ace_lb_fill_q,
    input logic                            lb_ace_wr_valid_s0,
    input wr_req_t                         lb_ace_wr_q,
    input logic                            ace_lb_wr_ready_s0,
    input logic                            ace_lb_wr_resp_valid_q,
    input wr_resp_t                        ace_lb_wr_resp_q,
    input logic                            snp_lb_take_valid_s1,
    input snp_take_t                       snp_lb_take_s1,
    input logic                            snp_lb_freeze_s0,
    input logic                            snoop_freeze_q,
    input logic            [NUM_LINES-1:0] lb_snp_line_owned_s0,
    input logic            [NUM_LINES-1:0] lb_snp_line_wb_issued_s0,
    input logic                            wrq_out_valid_q,
    input logic            [NUM_LINES-1:0] lb_rdp_line_held_s0,
    input line_addr_vec_t                  lb_rdp_line_addr_q,
    input line_state_vec_t                 line_all_state_q,
    input line_tag_vec_t                   line_all_tag_q,
    input own_op_e         [NUM_LINES-1:0] line_all_op_q,
    input logic            [NUM_LINES-1:0] line_all_wr_taken_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // OWNERSHIP SHADOW
  logic [NUM_LINES-1:0] granted_q;  // fill done without error, not since taken
  logic [NUM_LINES-1:0] taken_q;  // invalidated by a snoop, no fill since
  logic [NUM_LINES-1:0][LINE_ADDR_W-1:0] grant_addr_q;
  logic [NUM_LINES-1:0][LINE_ADDR_W-1:0] req_addr_q;
  logic [NUM_LINES-1:0] refilled_q;  // filled again after a snoop took it

  // OPEN REQUESTS
  logic [NUM_LINES-1:0] own_open_q;  // ownership request awaiting its last fill beat
  own_op_e [NUM_LINES-1:0] own_op_q;
  logic [NUM_LINES-1:0] wr_open_q;  // write awaiting its response

  // SNOOP CAPTURE
  logic [NUM_LINES-1:0] capture_owned_q;  // owned at the AC handshake
  logic [NUM_LINES-1:0] capture_wb_issued_q;

  logic own_fire_s0;
  logic wr_fire_s0;
  logic wr_line_op_s0;
  logic fill_ok_last_s0;
  logic steal_s0;
  logic fill_last_s0;
  logic refill_s0;
  logic [NUM_LINES-1:0] line_owns_s0;

  assign own_fire_s0 = lb_ace_own_valid_q && ace_lb_own_ready_s0;
  assign wr_fire_s0 = lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0;
  assign wr_line_op_s0 = (lb_ace_wr_q.op == WR_WRITE_BACK) || (lb_ace_wr_q.op == WR_EVICT);
  assign fill_ok_last_s0 = ace_lb_fill_valid_q && ace_lb_fill_q.last
      && (ace_lb_fill_q.err_onehot == '0);
  assign steal_s0 = snp_lb_take_valid_s1 && snp_lb_take_s1.invalidate;
  assign fill_last_s0 = ace_lb_fill_valid_q && ace_lb_fill_q.last;
  assign refill_s0 = fill_ok_last_s0 && taken_q[ace_lb_fill_q.line];

  // OWNED OR EVICTING WITH NO WRITE TAKEN
  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      line_owns_s0[l] = (line_all_state_q[l] == LINE_OWNED)
          || (line_all_state_q[l] == LINE_CLOSING)
          || ((line_all_state_q[l] == LINE_EVICTING) && !line_all_wr_taken_q[l]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q    <= '0;
      taken_q      <= '0;
      refilled_q   <= '0;
      grant_addr_q <= '0;
      req_addr_q   <= '0;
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
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_open_q <= '0;
      own_op_q   <= '0;
      wr_open_q  <= '0;
    end else begin
      if (fill_last_s0) own_open_q[ace_lb_fill_q.line] <= 1'b0;
      if (own_fire_s0) begin
        own_open_q[lb_ace_own_q.line] <= 1'b1;
        own_op_q[lb_ace_own_q.line]   <= lb_ace_own_q.op;
      end
      if (ace_lb_wr_resp_valid_q) wr_open_q <= wr_open_q & ~ace_lb_wr_resp_q.line_onehot;
      if (wr_fire_s0) wr_open_q[lb_ace_wr_q.line] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_owned_q     <= '0;
      capture_wb_issued_q <= '0;
    end else if (snp_lb_freeze_s0) begin
      capture_owned_q     <= lb_snp_line_owned_s0;
      capture_wb_issued_q <= lb_snp_line_wb_issued_s0;
    end
  end

  // ONE OWNER PER ADDRESS
  for (genvar i = 0; i < NUM_LINES; i++) begin : g_first
    for (genvar j = i + 1; j < NUM_LINES; j++) begin : g_second
      unique_owner_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          (lb_rdp_line_held_s0[i] && lb_rdp_line_held_s0[j]
           && line_all_tag_q[i].coherent && line_all_tag_q[j].coherent)
          |-> (lb_rdp_line_addr_q[i] != lb_rdp_line_addr_q[j]));
    end
  end

  // WRITEBACK AND EVICT
  writeback_owned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_fire_s0 && wr_line_op_s0)
      |-> (granted_q[lb_ace_wr_q.line] && (grant_addr_q[lb_ace_wr_q.line] == lb_ace_wr_q.line_addr)));

  no_writeback_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_fire_s0 && wr_line_op_s0) |-> !taken_q[lb_ace_wr_q.line]);

  // LINE STATE AGAINST THE SHADOW
  // These are the strengthening invariants of the formal ownership proof.
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    coherent_class_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_all_state_q[l] inside {LINE_DECIDE, LINE_WAIT_DATA, LINE_REQUEST, LINE_REQUESTED,
            LINE_OWNED, LINE_CLOSING, LINE_EVICTING, LINE_LOST, LINE_SNOOPED})
        |-> line_all_tag_q[l].coherent);

    noncoherent_class_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_all_state_q[l] inside {LINE_NC_WAIT, LINE_NC_WRITING, LINE_NC_DONE})
        |-> !line_all_tag_q[l].coherent);

    own_open_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_open_q[l] == (line_all_state_q[l] == LINE_REQUESTED));

    own_open_request_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_open_q[l] |-> ((own_op_q[l] == line_all_op_q[l])
            && (req_addr_q[l] == line_all_tag_q[l].line_addr)));

    wr_open_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_open_q[l] == (line_all_wr_taken_q[l] && ((line_all_state_q[l] == LINE_EVICTING)
            || (line_all_state_q[l] == LINE_NC_WRITING))));

    wr_taken_state_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_all_wr_taken_q[l] |-> (line_all_state_q[l] inside {LINE_EVICTING, LINE_NC_WRITING,
            LINE_NC_DONE, LINE_FAILED, LINE_SNOOPED}));

    grant_match_a :
    assert property (@(posedge clk) disable iff (!rst_n) granted_q[l] == line_owns_s0[l]);

    grant_addr_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        granted_q[l] |-> ((grant_addr_q[l] == line_all_tag_q[l].line_addr) && !taken_q[l]));

    snoop_capture_owned_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (snoop_freeze_q && capture_owned_q[l]) |-> line_owns_s0[l]);

    snoop_capture_wb_issued_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (snoop_freeze_q && capture_wb_issued_q[l])
        |-> ((line_all_state_q[l] == LINE_EVICTING) && line_all_wr_taken_q[l]));
  end

  // REQUEST REGISTERS
  own_out_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_ace_own_valid_q |-> ((line_all_state_q[lb_ace_own_q.line] == LINE_REQUEST)
          && (lb_ace_own_q.line_addr == line_all_tag_q[lb_ace_own_q.line].line_addr)
          && (lb_ace_own_q.op == line_all_op_q[lb_ace_own_q.line])));

  wr_out_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrq_out_valid_q |-> (!line_all_wr_taken_q[lb_ace_wr_q.line]
          && (lb_ace_wr_q.line_addr == line_all_tag_q[lb_ace_wr_q.line].line_addr)
          && ((line_all_state_q[lb_ace_wr_q.line] == LINE_NC_WRITING)
              ? (lb_ace_wr_q.op == WR_WRITE_NO_SNOOP)
              : ((line_all_state_q[lb_ace_wr_q.line] == LINE_EVICTING) && wr_line_op_s0))));

  // COVERAGE
  refill_after_take_c :
  cover property (@(posedge clk) disable iff (!rst_n) refill_s0);

  writeback_after_refill_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_fire_s0 && (lb_ace_wr_q.op == WR_WRITE_BACK) && refilled_q[lb_ace_wr_q.line]);

  regrant_writeback_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_fire_s0 && (lb_ace_wr_q.op == WR_WRITE_BACK) && granted_q[lb_ace_wr_q.line]);

endmodule

bind hb_line_buffer hb_ownership_checker u_hb_ownership_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .lb_ace_own_valid_q      (lb_ace_own_valid_q),
    .lb_ace_own_q            (lb_ace_own_q),
    .ace_lb_own_ready_s0     (ace_lb_own_ready_s0),
    .ace_lb_fill_valid_q     (ace_lb_fill_valid_q),
    .ace_lb_fill_q           (ace_lb_fill_q),
    .lb_ace_wr_valid_s0      (lb_ace_wr_valid_s0),
    .lb_ace_wr_q             (lb_ace_wr_q),
    .ace_lb_wr_ready_s0      (ace_lb_wr_ready_s0),
    .ace_lb_wr_resp_valid_q  (ace_lb_wr_resp_valid_q),
    .ace_lb_wr_resp_q        (ace_lb_wr_resp_q),
    .snp_lb_take_valid_s1    (snp_lb_take_valid_s1),
    .snp_lb_take_s1          (snp_lb_take_s1),
    .snp_lb_freeze_s0        (snp_lb_freeze_s0),
    .snoop_freeze_q          (snoop_freeze_q),
    .lb_snp_line_owned_s0    (lb_snp_line_owned_s0),
    .lb_snp_line_wb_issued_s0(lb_snp_line_wb_issued_s0),
    .wrq_out_valid_q         (wrq_out_valid_q),
    .lb_rdp_line_held_s0     (lb_rdp_line_held_s0),
    .lb_rdp_line_addr_q      (lb_rdp_line_addr_q),
    .line_all_state_q        (line_all_state_q),
    .line_all_tag_q          (line_all_tag_q),
    .line_all_op_q           (line_all_op_q),
    .line_all_wr_taken_q     (line_all_wr_taken_q)
);
