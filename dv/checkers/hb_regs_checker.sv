// APB and apply sequence checks for hb_regs.
// The checker samples rst_n synchronously in disable iff, which the design flops use asynchronously
/* verilator lint_off SYNCASYNCNET */
module hb_regs_checker
  import hb_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  irq,
    input logic                  access_s0,
    input logic                  write_ok_s0,

    input window_table_t                   reg_all_windows_q,
    input logic          [  NUM_PORTS-1:0] reg_all_port_enable_q,
    input logic          [  NUM_PORTS-1:0] reg_ing_quiesce_q,
    input logic          [    EPOCH_W-1:0] reg_all_epoch_q,
    input logic          [NUM_WINDOWS-1:0] reg_lb_close_windows_q,
    input logic                            reg_all_drain_q,

    input window_table_t                 shadow_windows_q,
    input logic          [NUM_PORTS-1:0] shadow_port_enable_q,
    input logic          [NUM_PORTS-1:0] quiesce_cmd_q,
    input logic          [          3:0] irq_status_q,
    input logic          [          3:0] irq_enable_q,
    input logic                          apply_busy_s0,
    input logic                          apply_switch_s0,
    input logic                          apply_timeout_s0,
    input logic                          apply_reject_s0,
    input logic          [NUM_PORTS-1:0] apply_affected_q,
    input logic          [         15:0] apply_drain_cycles_q,
    input logic                          apply_close_armed_q,

    input err_event_t [NUM_SOURCES-1:0] err_source_s0,
    input err_count_t [NUM_SOURCES-1:0] err_source_count_s0,
    input logic                         err_clear_s0,
    input err_event_t                   err_info_q,
    input logic                         err_overflow_q,
    input logic       [           15:0] err_count_q
);

  // APB PROTOCOL
  access_after_setup_a :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_psel && apb_penable) |-> $past(
      apb_psel && (!apb_penable || !apb_pready)
  ));

  access_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_psel && apb_penable) |-> ($stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  )));

  // ONE WRITE PER ACCESS
  // A register changes only at the end of the first access cycle, the one
  // with PREADY low, and the response follows in the next cycle.
  write_in_first_access_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ok_s0 |-> (apb_psel && apb_penable && apb_pwrite && !apb_pready));

  response_follows_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) access_s0 |=> apb_pready);

  slverr_in_access_a :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> (apb_psel && apb_penable));

  refused_write_no_change_a :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_pslverr && apb_pwrite) |-> ($stable(
      shadow_windows_q
  ) && $stable(
      shadow_port_enable_q
  )));

  shadow_only_by_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      write_ok_s0
  ) |-> ($stable(
      shadow_windows_q
  ) && $stable(
      shadow_port_enable_q
  )));

  // ACTIVE COPY AND EPOCH
  active_only_at_switch_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      reg_all_windows_q
  ) || !$stable(
      reg_all_port_enable_q
  ) |-> $past(
      apply_switch_s0
  ));

  epoch_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      apply_switch_s0
  ) |-> (reg_all_epoch_q == $past(
      reg_all_epoch_q
  ) + 1'b1));

  epoch_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      apply_switch_s0
  ) |-> $stable(
      reg_all_epoch_q
  ));

  switch_loads_shadow_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      apply_switch_s0
  ) |-> ((reg_all_windows_q == $past(
      shadow_windows_q
  )) && (reg_all_port_enable_q == $past(
      shadow_port_enable_q
  ))));

  // QUIESCE AND DRAIN
  quiesce_cause_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_ing_quiesce_q & ~quiesce_cmd_q) != '0 |-> apply_busy_s0);

  drain_in_apply_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_all_drain_q || (reg_lb_close_windows_q != '0)) |-> apply_busy_s0);

  shadow_frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      apply_busy_s0
  ) |-> ($stable(
      shadow_windows_q
  ) && $stable(
      shadow_port_enable_q
  )));

  abort_clears_state_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      apply_timeout_s0
  ) || $past(
      apply_reject_s0
  ) |-> (!apply_busy_s0 && (apply_affected_q == '0) && (reg_lb_close_windows_q == '0) &&
         !reg_all_drain_q && (apply_drain_cycles_q == '0) && (reg_ing_quiesce_q == quiesce_cmd_q)));

  // CLOSE MASK
  localparam int unsigned CLOSE_DELAY_MAX = 64;

  close_mask_armed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_lb_close_windows_q != '0) |-> apply_close_armed_q);

  switch_after_close_a :
  assert property (@(posedge clk) disable iff (!rst_n) apply_switch_s0 |-> apply_close_armed_q);

  close_delay_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apply_busy_s0 && (apply_drain_cycles_q > 16'(CLOSE_DELAY_MAX))) |-> apply_close_armed_q);

  abort_clears_close_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      apply_timeout_s0
  ) |-> !apply_close_armed_q);

  // ERROR LOG
  // The reference count adds every event of a cycle in that cycle. The log
  // registers the cycle's sum first, so its count trails by one cycle.
  logic [ 7:0] cycle_events_s0;
  logic [16:0] model_sum_s0;
  logic [15:0] model_count_q;
  logic        record_lost_s0;
  logic        overflow_next_s0;

  always_comb begin
    cycle_events_s0 = '0;
    record_lost_s0  = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      cycle_events_s0 = cycle_events_s0 + 8'(err_source_count_s0[source]);
      if (err_source_count_s0[source] > ERR_INC_W'(1)) record_lost_s0 = 1'b1;
    end
    model_sum_s0 = {1'b0, err_clear_s0 ? 16'h0 : model_count_q} + 17'(cycle_events_s0);
  end

  assign overflow_next_s0 = record_lost_s0 || (err_overflow_q && !err_clear_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_sum_s0[16] ? 16'hFFFF : model_sum_s0[15:0];
    end
  end

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    err_record_with_count_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        err_source_s0[source].valid == (err_source_count_s0[source] != '0));
  end

  err_count_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_count_q == $past(model_count_q));

  err_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_overflow_q == $past(overflow_next_s0));

  err_first_record_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (err_info_q.valid && !err_clear_s0) |=> $stable(
      err_info_q
  ));

  err_overflow_c :
  cover property (@(posedge clk) disable iff (!rst_n) err_overflow_q);

  err_count_burst_c :
  cover property (@(posedge clk) disable iff (!rst_n) cycle_events_s0 > 8'd3);

  // INTERRUPT
  irq_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind hb_regs hb_regs_checker #(
    .NUM_SOURCES(NUM_ERR_SOURCES)
) u_hb_regs_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .apb_psel              (apb_psel),
    .apb_penable           (apb_penable),
    .apb_pwrite            (apb_pwrite),
    .apb_paddr             (apb_paddr),
    .apb_pwdata            (apb_pwdata),
    .apb_pstrb             (apb_pstrb),
    .apb_pready            (apb_pready),
    .apb_pslverr           (apb_pslverr),
    .irq                   (irq),
    .access_s0             (access_s0),
    .write_ok_s0           (write_ok_s0),
    .reg_all_windows_q     (reg_all_windows_q),
    .reg_all_port_enable_q (reg_all_port_enable_q),
    .reg_ing_quiesce_q     (reg_ing_quiesce_q),
    .reg_all_epoch_q       (reg_all_epoch_q),
    .reg_lb_close_windows_q(reg_lb_close_windows_q),
    .reg_all_drain_q       (reg_all_drain_q),
    .shadow_windows_q      (shadow_windows_q),
    .shadow_port_enable_q  (shadow_port_enable_q),
    .quiesce_cmd_q         (quiesce_cmd_q),
    .irq_status_q          (irq_status_q),
    .irq_enable_q          (irq_enable_q),
    .apply_busy_s0         (apply_busy_s0),
    .apply_switch_s0       (u_apply.switch_s0),
    .apply_timeout_s0      (u_apply.timeout_s0),
    .apply_reject_s0       (u_apply.reject_s0),
    .apply_affected_q      (u_apply.affected_q),
    .apply_drain_cycles_q  (u_apply.drain_cycles_q),
    .apply_close_armed_q   (u_apply.close_armed_q),
    .err_source_s0         (err_source_s0),
    .err_source_count_s0   (err_source_count_s0),
    .err_clear_s0          (err_clear_s0),
    .err_info_q            (err_info_q),
    .err_overflow_q        (err_overflow_q),
    .err_count_q           (err_count_q)
);
