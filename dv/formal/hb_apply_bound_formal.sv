// Formal harness of the apply sequencer bound from request to idle.
module hb_apply_bound_formal
  import hb_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          apply_start_s0,
    input window_table_t                 shadow_windows_q,
    input logic          [NUM_PORTS-1:0] shadow_port_enable_q,
    input logic                          quiesce_write_s0,
    input logic          [NUM_PORTS-1:0] quiesce_write_data_s0,
    input logic          [         15:0] drain_timeout_q,
    input logic          [NUM_PORTS-1:0] ing_reg_port_idle_s0,
    input logic          [NUM_PORTS-1:0] trk_reg_port_busy_s0,
    input logic          [NUM_PORTS-1:0] rdp_reg_port_busy_s0,
    input logic                          lb_reg_window_busy_s0
);

  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned SPAN_W = TIMEOUT_W + 1;
  localparam int unsigned APPLY_OVERHEAD = 3;  // check, decide and resume cycles

  // DUT OUTPUTS
  logic          [  NUM_PORTS-1:0] quiesce_cmd_q;
  logic                            apply_busy_s0;
  logic                            apply_rejected_q;
  logic                            apply_aborted_q;
  logic                            apply_done_q;
  err_event_t                      apply_err_q;
  window_table_t                   reg_all_windows_q;
  logic          [  NUM_PORTS-1:0] reg_all_port_enable_q;
  logic          [  NUM_PORTS-1:0] reg_ing_quiesce_q;
  logic          [    EPOCH_W-1:0] reg_all_epoch_q;
  logic          [NUM_WINDOWS-1:0] reg_lb_close_windows_q;
  logic                            reg_all_drain_q;

  // HARNESS STATE
  logic                            init_q = 1'b1;
  logic          [     SPAN_W-1:0] busy_cycles_q;  // cycles spent busy in this apply
  logic          [  TIMEOUT_W-1:0] timeout_max_q;  // largest drain timeout since the request
  logic          [  TIMEOUT_W-1:0] timeout_max_s0;

  logic          [     SPAN_W-1:0] limit_s0;
  logic                            slow_bad_s0;
  logic                            slow_bad_q;
  logic                            step_bad_s0;
  logic                            step_bad_q;

  hb_regs_apply u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apply_start_s0        (apply_start_s0),
      .shadow_windows_q      (shadow_windows_q),
      .shadow_port_enable_q  (shadow_port_enable_q),
      .quiesce_write_s0      (quiesce_write_s0),
      .quiesce_write_data_s0 (quiesce_write_data_s0),
      .drain_timeout_q       (drain_timeout_q),
      .quiesce_cmd_q         (quiesce_cmd_q),
      .apply_busy_s0         (apply_busy_s0),
      .apply_rejected_q      (apply_rejected_q),
      .apply_aborted_q       (apply_aborted_q),
      .apply_done_q          (apply_done_q),
      .apply_err_q           (apply_err_q),
      .reg_all_windows_q     (reg_all_windows_q),
      .reg_all_port_enable_q (reg_all_port_enable_q),
      .reg_ing_quiesce_q     (reg_ing_quiesce_q),
      .reg_all_epoch_q       (reg_all_epoch_q),
      .reg_lb_close_windows_q(reg_lb_close_windows_q),
      .reg_all_drain_q       (reg_all_drain_q),
      .ing_reg_port_idle_s0  (ing_reg_port_idle_s0),
      .trk_reg_port_busy_s0  (trk_reg_port_busy_s0),
      .rdp_reg_port_busy_s0  (rdp_reg_port_busy_s0),
      .lb_reg_window_busy_s0 (lb_reg_window_busy_s0)
  );

  // INPUT CONSTRAINTS
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // APPLY refused while an apply runs
  always_comb begin
    if (rst_n && apply_busy_s0) assume (!apply_start_s0);
  end

  // BOUND TRACKING
  // The drain timeout register stays writable during an apply, so the bound
  // takes the largest value it has held since the request.
  assign timeout_max_s0 = (drain_timeout_q > timeout_max_q) ? drain_timeout_q : timeout_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
      timeout_max_q <= '0;
    end else begin
      if (apply_start_s0) begin
        busy_cycles_q <= '0;
        timeout_max_q <= drain_timeout_q;
      end else if (apply_busy_s0) begin
        if (busy_cycles_q != '1) busy_cycles_q <= busy_cycles_q + 1'b1;
        timeout_max_q <= timeout_max_s0;
      end
    end
  end

  // PROPERTY CHECKS
  // A zero timeout still spends one cycle in the drain state.
  always_comb begin
    limit_s0 = SPAN_W'((timeout_max_s0 == '0) ? 16'd1 : timeout_max_s0) + SPAN_W'(APPLY_OVERHEAD);
    slow_bad_s0 = apply_busy_s0 && (busy_cycles_q >= limit_s0);
  end

  // INDUCTION STRENGTHENING
  // Ties the harness count to the sequencer state so that k-induction closes
  // on the 16-bit timeout, which pdr does not.
  localparam logic [2:0] STATE_IDLE = 3'd0;  // encodings of the sequencer states
  localparam logic [2:0] STATE_CHECK = 3'd1;
  localparam logic [2:0] STATE_DECIDE = 3'd2;
  localparam logic [2:0] STATE_DRAIN = 3'd3;
  localparam logic [2:0] STATE_RESUME = 3'd4;

  always_comb begin
    case (3'(u_dut.state_q))
      STATE_IDLE: step_bad_s0 = 1'b0;
      STATE_CHECK: step_bad_s0 = (busy_cycles_q != '0);
      STATE_DECIDE: step_bad_s0 = (busy_cycles_q != SPAN_W'(1));
      STATE_DRAIN: begin
        step_bad_s0 = (busy_cycles_q != SPAN_W'(u_dut.drain_cycles_q) + SPAN_W'(2))
            || (SPAN_W'(u_dut.drain_cycles_q) >= SPAN_W'((timeout_max_q == '0) ? 16'd1 : timeout_max_q));
      end
      STATE_RESUME: begin
        step_bad_s0 = (busy_cycles_q > SPAN_W'((timeout_max_q == '0) ? 16'd1 : timeout_max_q) + SPAN_W'(2));
      end
      default: step_bad_s0 = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slow_bad_q <= 1'b0;
      step_bad_q <= 1'b0;
    end else begin
      slow_bad_q <= slow_bad_s0;
      step_bad_q <= step_bad_s0;
    end
  end

  // PROPERTIES
  apply_bound_ap :
  assert property (@(posedge clk) !slow_bad_q);

  apply_step_ap :
  assert property (@(posedge clk) !step_bad_q);

endmodule
