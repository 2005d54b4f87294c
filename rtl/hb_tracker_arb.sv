// Round-robin pick of one retiring tracker entry per cycle.
module hb_tracker_arb
  import hb_pkg::*;
  import hb_tracker_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  trk_vec_t                 trk_arb_eligible_s0,
    output logic                     arb_trk_pick_valid_s0,
    output logic     [TRK_IDX_W-1:0] arb_trk_pick_idx_s0,
    output trk_vec_t                 arb_trk_pick_onehot_s0
);

  logic     [TRK_IDX_W-1:0] favour_q;  // first index in round-robin order
  trk_vec_t                 upper_mask_s0;
  trk_vec_t                 upper_eligible_s0;
  trk_vec_t                 upper_first_s0;
  trk_vec_t                 any_first_s0;

  // PICK
  assign upper_mask_s0 = {NUM_TRK{1'b1}} << favour_q;
  assign upper_eligible_s0 = trk_arb_eligible_s0 & upper_mask_s0;
  assign arb_trk_pick_valid_s0 = |trk_arb_eligible_s0;
  assign arb_trk_pick_idx_s0 = (|upper_eligible_s0) ? trk_lowest_set(
      upper_eligible_s0
  ) : trk_lowest_set(
      trk_arb_eligible_s0
  );

  // The one-hot pick is formed from the eligible bits, not decoded from the
  // index, because the retire fields are selected with it.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      upper_first_s0[i] = upper_eligible_s0[i]
          && ((upper_eligible_s0 & ~({NUM_TRK{1'b1}} << i)) == '0);
      any_first_s0[i] = trk_arb_eligible_s0[i]
          && ((trk_arb_eligible_s0 & ~({NUM_TRK{1'b1}} << i)) == '0);
    end
  end

  assign arb_trk_pick_onehot_s0 = (|upper_eligible_s0) ? upper_first_s0 : any_first_s0;

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      favour_q <= '0;
    end else if (arb_trk_pick_valid_s0) begin
      favour_q <= arb_trk_pick_idx_s0 + 1'b1;
    end
  end

endmodule
