// Formal harness of the epoch switch against held lines and busy ports.
module hb_apply_close_formal
  import hb_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            apply_start_s0,
    input window_table_t                   shadow_windows_q,
    input logic          [  NUM_PORTS-1:0] shadow_port_enable_q,
    input logic                            quiesce_write_s0,
    input logic          [  NUM_PORTS-1:0] quiesce_write_data_s0,
    input logic          [           15:0] drain_timeout_q,
    input logic          [  NUM_PORTS-1:0] ing_reg_port_idle_s0,
    input logic          [  NUM_PORTS-1:0] trk_reg_port_busy_s0,
    input logic          [  NUM_PORTS-1:0] rdp_reg_port_busy_s0,
    input logic          [NUM_WINDOWS-1:0] held_windows_s0         // windows with a line not free
);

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
  logic                            lb_reg_window_busy_s0;

  // HARNESS STATE
  logic                            init_q = 1'b1;
  window_table_t                   shadow_prev_q;
  window_table_t                   active_prev_q;
  logic          [  NUM_PORTS-1:0] enable_prev_q;  // shadow enables
  logic          [  NUM_PORTS-1:0] active_enable_prev_q;
  logic          [NUM_WINDOWS-1:0] held_prev_q;
  logic          [  NUM_PORTS-1:0] port_busy_prev_q;
  logic          [  NUM_PORTS-1:0] port_busy_s0;

  // As the line buffer forms it: a line of a closing window is still held
  assign lb_reg_window_busy_s0 = |(held_windows_s0 & reg_lb_close_windows_q);
  assign port_busy_s0 = ~ing_reg_port_idle_s0 | trk_reg_port_busy_s0 | rdp_reg_port_busy_s0;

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

  // The register file refuses APPLY and shadow writes while an apply runs,
  // and the APPLY write is itself the access of its cycle.
  always_comb begin
    if (rst_n && apply_busy_s0) assume (!apply_start_s0);
    if (rst_n && apply_busy_s0) assume (shadow_windows_q == shadow_prev_q);
    if (rst_n && apply_busy_s0) assume (shadow_port_enable_q == enable_prev_q);
  end

  // PREVIOUS CYCLE
  always_ff @(posedge clk) begin
    shadow_prev_q        <= shadow_windows_q;
    enable_prev_q        <= shadow_port_enable_q;
    active_prev_q        <= reg_all_windows_q;
    active_enable_prev_q <= reg_all_port_enable_q;
    held_prev_q          <= held_windows_s0;
    port_busy_prev_q     <= port_busy_s0;
  end

  // PROPERTY CHECKS
  // A window whose enable, range or coherent bit the last edge changed must
  // have had no held line before that edge, and every port that it listed
  // before or after, or whose enable changed, must have been idle.
  logic [NUM_WINDOWS-1:0] close_changed_s0;
  logic [  NUM_PORTS-1:0] touched_ports_s0;
  logic                   held_bad_s0;
  logic                   port_bad_s0;

  always_comb begin
    touched_ports_s0 = reg_all_port_enable_q ^ active_enable_prev_q;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      close_changed_s0[i] = (reg_all_windows_q[i].enable != active_prev_q[i].enable)
          || (reg_all_windows_q[i].base != active_prev_q[i].base)
          || (reg_all_windows_q[i].limit != active_prev_q[i].limit)
          || (reg_all_windows_q[i].coherent != active_prev_q[i].coherent);
      if (reg_all_windows_q[i] != active_prev_q[i]) begin
        touched_ports_s0 = touched_ports_s0 | reg_all_windows_q[i].port_mask
            | active_prev_q[i].port_mask;
      end
    end
    held_bad_s0 = !init_q && rst_n && ((close_changed_s0 & held_prev_q) != '0);
    port_bad_s0 = !init_q && rst_n && ((touched_ports_s0 & port_busy_prev_q) != '0);
  end

  // PROPERTIES
  switch_held_ap :
  assert property (@(posedge clk) !held_bad_s0);

  switch_ports_ap :
  assert property (@(posedge clk) !port_bad_s0);

endmodule
