// Apply sequencer that moves the shadow configuration into the active copy.
module hb_regs_apply
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER FILE
    input logic apply_start_s0,  // accepted APPLY write
    input window_table_t shadow_windows_q,
    input logic [NUM_PORTS-1:0] shadow_port_enable_q,
    input logic quiesce_write_s0,
    input logic [NUM_PORTS-1:0] quiesce_write_data_s0,
    input logic [15:0] drain_timeout_q,
    output logic [NUM_PORTS-1:0] quiesce_cmd_q,
    output logic apply_busy_s0,
    output logic apply_rejected_q,
    output logic apply_aborted_q,
    output logic apply_done_q,  // one-cycle pulse at the end of an apply
    output err_event_t apply_err_q,

    // ACTIVE CONFIGURATION AND DRAIN CONTROL
    output window_table_t                   reg_all_windows_q,
    output logic          [  NUM_PORTS-1:0] reg_all_port_enable_q,
    output logic          [  NUM_PORTS-1:0] reg_ing_quiesce_q,
    output logic          [    EPOCH_W-1:0] reg_all_epoch_q,
    output logic          [NUM_WINDOWS-1:0] reg_lb_close_windows_q,
    output logic                            reg_all_drain_q,

    // DRAIN STATUS
    input logic [NUM_PORTS-1:0] ing_reg_port_idle_s0,
    input logic [NUM_PORTS-1:0] trk_reg_port_busy_s0,
    input logic [NUM_PORTS-1:0] rdp_reg_port_busy_s0,
    input logic                 lb_reg_window_busy_s0
);

  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned CLOSE_DELAY_MAX = 64;  // drain cycles before closing regardless

  typedef enum logic [2:0] {
    APPLY_IDLE   = 3'd0,
    APPLY_CHECK  = 3'd1,
    APPLY_DECIDE = 3'd2,
    APPLY_DRAIN  = 3'd3,
    APPLY_RESUME = 3'd4,
    APPLY_FATAL  = 3'd5
  } apply_state_e;

  apply_state_e                                    state_q;
  apply_state_e                                    state_d;
  logic         [NUM_WINDOWS-1:0][NUM_WINDOWS-1:0] overlap_pair_q;  // bit [i][j] only for j > i
  logic         [NUM_WINDOWS-1:0][NUM_WINDOWS-1:0] overlap_pair_s0;
  logic         [  NUM_PORTS-1:0]                  affected_q;
  logic         [  NUM_PORTS-1:0]                  affected_s0;
  logic         [NUM_WINDOWS-1:0]                  close_q;
  logic         [NUM_WINDOWS-1:0]                  close_s0;
  logic         [  TIMEOUT_W-1:0]                  drain_cycles_q;
  logic                                            drain_seen_q;
  logic                                            close_armed_q;

  logic                                            check_en_s0;
  logic                                            overlap_s0;
  logic         [  NUM_PORTS-1:0]                  port_clear_s0;
  logic                                            drained_s0;
  logic                                            ports_idle_s0;
  logic                                            arm_close_s0;
  logic                                            switch_s0;
  logic                                            timeout_s0;
  logic                                            reject_s0;
  logic                                            enter_drain_s0;
  logic                                            clear_apply_s0;
  logic                                            fatal_s0;
  logic         [  NUM_PORTS-1:0]                  quiesce_cmd_d;
  logic         [  NUM_PORTS-1:0]                  apply_quiesce_d;
  err_event_t                                      apply_err_d;

  // SHADOW AGAINST ACTIVE
  always_comb begin
    overlap_pair_s0 = '0;
    affected_s0     = shadow_port_enable_q ^ reg_all_port_enable_q;
    close_s0        = '0;
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      for (int j = i + 1; j < NUM_WINDOWS; j++) begin
        overlap_pair_s0[i][j] = shadow_windows_q[i].enable && shadow_windows_q[j].enable &&
            (shadow_windows_q[i].base <= shadow_windows_q[j].limit) &&
            (shadow_windows_q[j].base <= shadow_windows_q[i].limit);
      end
      if (shadow_windows_q[i] != reg_all_windows_q[i]) begin
        affected_s0 = affected_s0 | shadow_windows_q[i].port_mask | reg_all_windows_q[i].port_mask;
      end
      close_s0[i] = (shadow_windows_q[i].enable != reg_all_windows_q[i].enable) ||
          (shadow_windows_q[i].base != reg_all_windows_q[i].base) ||
          (shadow_windows_q[i].limit != reg_all_windows_q[i].limit) ||
          (shadow_windows_q[i].coherent != reg_all_windows_q[i].coherent);
    end
  end

  // DRAIN CONDITION
  assign overlap_s0 = |overlap_pair_q;
  assign port_clear_s0 = ing_reg_port_idle_s0 & ~trk_reg_port_busy_s0 & ~rdp_reg_port_busy_s0;
  assign ports_idle_s0 = &(ing_reg_port_idle_s0 | ~affected_q);
  assign drained_s0 = (&(port_clear_s0 | ~affected_q)) && close_armed_q && !lb_reg_window_busy_s0;

  // STATE MACHINE
  always_comb begin
    state_d        = state_q;
    check_en_s0    = 1'b0;
    reject_s0      = 1'b0;
    enter_drain_s0 = 1'b0;
    switch_s0      = 1'b0;
    timeout_s0     = 1'b0;
    clear_apply_s0 = 1'b0;
    fatal_s0       = 1'b0;
    unique case (state_q)
      APPLY_IDLE: begin
        if (apply_start_s0) begin
          state_d = APPLY_CHECK;
        end
      end
      APPLY_CHECK: begin
        check_en_s0 = 1'b1;
        state_d = APPLY_DECIDE;
      end
      APPLY_DECIDE: begin
        if (overlap_s0) begin
          reject_s0      = 1'b1;
          clear_apply_s0 = 1'b1;
          state_d        = APPLY_IDLE;
        end else begin
          enter_drain_s0 = 1'b1;
          state_d        = APPLY_DRAIN;
        end
      end
      APPLY_DRAIN: begin
        if (drained_s0 && drain_seen_q) begin
          switch_s0 = 1'b1;
          state_d   = APPLY_RESUME;
        end else if ({1'b0, drain_cycles_q} + 1'b1 >= {1'b0, drain_timeout_q}) begin
          timeout_s0     = 1'b1;
          clear_apply_s0 = 1'b1;
          state_d        = APPLY_IDLE;
        end
      end
      APPLY_RESUME: begin
        clear_apply_s0 = 1'b1;
        state_d        = APPLY_IDLE;
      end
      APPLY_FATAL: begin
        state_d = APPLY_FATAL;
      end
      default: begin
        // Hold the apply state for reset rather than restart from idle
        fatal_s0 = 1'b1;
        state_d  = APPLY_FATAL;
      end
    endcase
  end

  assign apply_busy_s0 = (state_q != APPLY_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= APPLY_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // CHECK RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_pair_q <= '0;
      affected_q     <= '0;
      close_q        <= '0;
    end else if (check_en_s0 || clear_apply_s0) begin
      overlap_pair_q <= clear_apply_s0 ? '0 : overlap_pair_s0;
      affected_q     <= clear_apply_s0 ? '0 : affected_s0;
      close_q        <= clear_apply_s0 ? '0 : close_s0;
    end
  end

  // DRAIN TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_cycles_q <= '0;
      drain_seen_q   <= 1'b0;
    end else if (enter_drain_s0 || clear_apply_s0) begin
      drain_cycles_q <= '0;
      drain_seen_q   <= 1'b0;
    end else if (state_q == APPLY_DRAIN) begin
      drain_cycles_q <= drain_cycles_q + 1'b1;
      drain_seen_q   <= drained_s0;
    end
  end

  // CLOSE SET AND DRAIN PRIORITY
  // Closing waits for the last piece of every affected port, or at most
  // CLOSE_DELAY_MAX drain cycles. A line closed earlier turns away the pieces
  // still owed to it, and each then costs a WriteBack, its B and a second
  // ownership round trip.
  assign arm_close_s0 = (state_q == APPLY_DRAIN) && !close_armed_q &&
      (ports_idle_s0 || (drain_cycles_q >= TIMEOUT_W'(CLOSE_DELAY_MAX)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_all_drain_q <= 1'b0;
    end else if (enter_drain_s0 || clear_apply_s0) begin
      reg_all_drain_q <= !clear_apply_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_lb_close_windows_q <= '0;
      close_armed_q          <= 1'b0;
    end else if (arm_close_s0 || clear_apply_s0) begin
      reg_lb_close_windows_q <= clear_apply_s0 ? '0 : close_q;
      close_armed_q          <= !clear_apply_s0;
    end
  end

  // QUIESCE
  assign quiesce_cmd_d = quiesce_write_s0 ? quiesce_write_data_s0 : quiesce_cmd_q;
  assign apply_quiesce_d = (clear_apply_s0 || (state_d != APPLY_DRAIN && state_d != APPLY_RESUME &&
                                               state_d != APPLY_FATAL)) ? '0 : affected_q;

  // The port quiesce mask changes only on a command write or during an apply.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_cmd_q     <= '0;
      reg_ing_quiesce_q <= '0;
    end else begin
      if (quiesce_write_s0) quiesce_cmd_q <= quiesce_cmd_d;
      if (quiesce_write_s0 || apply_busy_s0) reg_ing_quiesce_q <= quiesce_cmd_d | apply_quiesce_d;
    end
  end

  // ACTIVE COPY AND EPOCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_all_windows_q     <= '0;
      reg_all_port_enable_q <= '0;
      reg_all_epoch_q       <= '0;
    end else if (switch_s0) begin
      reg_all_windows_q     <= shadow_windows_q;
      reg_all_port_enable_q <= shadow_port_enable_q;
      reg_all_epoch_q       <= reg_all_epoch_q + 1'b1;
    end
  end

  // OUTCOME
  always_comb begin
    apply_err_d       = '0;
    apply_err_d.valid = reject_s0 || timeout_s0 || fatal_s0;
    if (fatal_s0) begin
      apply_err_d.code = ERR_FATAL_STATE;
    end else if (timeout_s0) begin
      apply_err_d.code = ERR_DRAIN_TIMEOUT;
    end else if (reject_s0) begin
      apply_err_d.code = ERR_OVERLAP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_rejected_q <= 1'b0;
      apply_aborted_q  <= 1'b0;
      apply_done_q     <= 1'b0;
      apply_err_q      <= '0;
    end else begin
      if (apply_start_s0 || reject_s0) begin
        apply_rejected_q <= reject_s0;
      end
      if (apply_start_s0 || timeout_s0) begin
        apply_aborted_q <= timeout_s0;
      end
      apply_done_q <= switch_s0 || reject_s0 || timeout_s0;
      if (apply_err_d.valid || apply_err_q.valid) apply_err_q <= apply_err_d;
    end
  end

endmodule
