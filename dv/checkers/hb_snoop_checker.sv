// Snoop channel handshakes, response bound and line lock checks.
module hb_snoop_checker
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  ace_acvalid,
    input logic                  ace_acready,
    input logic [    ADDR_W-1:0] ace_acaddr,
    input logic [           3:0] ace_acsnoop,
    input logic                  ace_crvalid,
    input logic                  ace_crready,
    input logic [           4:0] ace_crresp,
    input logic                  ace_cdvalid,
    input logic                  ace_cdready,
    input logic [ACE_DATA_W-1:0] ace_cddata,
    input logic                  ace_cdlast,

    input logic                      snp_lb_take_valid_s1,
    input snp_take_t                 snp_lb_take_s1,
    input logic                      snp_lb_unlock_s0,
    input logic      [NUM_LINES-1:0] lb_snp_line_owned_s0,
    input logic      [NUM_LINES-1:0] trk_lb_rack_hold_s0
);

  localparam int unsigned CR_BOUND = 4;
  localparam int unsigned LOCK_BOUND = 8;

  // HANDSHAKES
  ac_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_acvalid && !ace_acready) |=> (ace_acvalid && $stable(
      ace_acaddr
  ) && $stable(
      ace_acsnoop
  )));

  cr_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_crvalid && !ace_crready) |=> (ace_crvalid && $stable(
      ace_crresp
  )));

  cd_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_cdvalid && !ace_cdready) |=> (ace_cdvalid && $stable(
      ace_cddata
  ) && $stable(
      ace_cdlast
  )));

  // RESPONSE RULES
  cr_no_error_a :
  assert property (@(posedge clk) disable iff (!rst_n) ace_crvalid |-> !ace_crresp[CRRESP_ERROR]);

  cr_pass_dirty_has_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_crvalid && ace_crresp[CRRESP_PASS_DIRTY] |-> ace_crresp[CRRESP_DATA_TRANSFER]);

  cr_pass_dirty_not_shared_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_crvalid |-> !(ace_crresp[CRRESP_PASS_DIRTY] && ace_crresp[CRRESP_IS_SHARED]));

  // CR BOUND
  // Cycles since the oldest AC handshake that has no CR yet. Only one snoop
  // is in flight, so one counter is enough.
  logic       waiting_q;
  logic [3:0] wait_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q    <= 1'b0;
      wait_count_q <= '0;
    end else begin
      if (ace_acvalid && ace_acready) begin
        waiting_q    <= 1'b1;
        wait_count_q <= '0;
      end else if (waiting_q && ace_crvalid) begin
        waiting_q <= 1'b0;
      end else if (waiting_q) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  cr_within_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> (wait_count_q < 4'(CR_BOUND)));

  one_snoop_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_acvalid && ace_acready) |-> !waiting_q && !ace_crvalid);

  // CD BEATS
  // CD may run ahead of its CR, so the balance of promised and sent beats
  // stays within one line either way.
  logic signed [3:0] cd_owed_q;
  logic        [1:0] cd_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_owed_q <= '0;
      cd_beat_q <= '0;
    end else begin
      cd_owed_q <= cd_owed_q
          + ((ace_crvalid && ace_crready && ace_crresp[CRRESP_DATA_TRANSFER]) ? 4'sd4 : 4'sd0)
          - ((ace_cdvalid && ace_cdready) ? 4'sd1 : 4'sd0);
      if (ace_cdvalid && ace_cdready) cd_beat_q <= cd_beat_q + 1'b1;
    end
  end

  cd_beats_balance_a :
  assert property (@(posedge clk) disable iff (!rst_n) (cd_owed_q <= 4'sd4)
      && (cd_owed_q >= -4'sd4));

  cd_last_on_fourth_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_cdvalid |-> (ace_cdlast == (cd_beat_q == 2'd3)));

  // LINE LOCK
  // The lock waits for the CR handshake, which the interconnect may delay, so
  // the bound counts only the cycles after it.
  logic       locked_q;
  logic       lock_cr_seen_q;
  logic [3:0] lock_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q       <= 1'b0;
      lock_cr_seen_q <= 1'b0;
      lock_count_q   <= '0;
    end else begin
      if (snp_lb_take_valid_s1 || snp_lb_unlock_s0) locked_q <= snp_lb_take_valid_s1;
      if (snp_lb_take_valid_s1) begin
        lock_cr_seen_q <= 1'b0;
      end else if (ace_crvalid && ace_crready) begin
        lock_cr_seen_q <= 1'b1;
      end
      lock_count_q <= (snp_lb_take_valid_s1 || !lock_cr_seen_q) ? '0 :
          (locked_q ? lock_count_q + 1'b1 : '0);
    end
  end

  lock_released_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked_q |-> (lock_count_q < 4'(LOCK_BOUND)));

  // The lookup runs from the state captured at the handshake, one cycle later
  take_after_handshake_a :
  assert property (@(posedge clk) disable iff (!rst_n) snp_lb_take_valid_s1 |-> $past(
      ace_acvalid && ace_acready
  ));

  unlock_only_when_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) snp_lb_unlock_s0 |-> locked_q);

  // No snoop meets an owned line whose RACK still waits for eligible writes
  rack_hold_never_snooped_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_lb_take_valid_s1 && ((lb_snp_line_owned_s0 & snp_lb_take_s1.line_onehot) != '0))
      |-> ((trk_lb_rack_hold_s0 & snp_lb_take_s1.line_onehot) == '0));

  // COVERAGE
  steal_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      snp_lb_take_valid_s1 && snp_lb_take_s1.invalidate);

  data_response_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      ace_crvalid && ace_crready && ace_crresp[CRRESP_DATA_TRANSFER]);

endmodule

bind hb_iocb hb_snoop_checker u_hb_snoop_checker (
    .clk                 (clk),
    .rst_n               (rst_sync_n),
    .ace_acvalid         (ace_acvalid),
    .ace_acready         (ace_acready),
    .ace_acaddr          (ace_acaddr),
    .ace_acsnoop         (ace_acsnoop),
    .ace_crvalid         (ace_crvalid),
    .ace_crready         (ace_crready),
    .ace_crresp          (ace_crresp),
    .ace_cdvalid         (ace_cdvalid),
    .ace_cdready         (ace_cdready),
    .ace_cddata          (ace_cddata),
    .ace_cdlast          (ace_cdlast),
    .snp_lb_take_valid_s1(snp_lb_take_valid_s1),
    .snp_lb_take_s1      (snp_lb_take_s1),
    .snp_lb_unlock_s0    (snp_lb_unlock_s0),
    .lb_snp_line_owned_s0(lb_snp_line_owned_s0),
    .trk_lb_rack_hold_s0 (trk_lb_rack_hold_s0)
);
