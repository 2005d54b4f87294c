// APB register file with shadow configuration, error log and interrupt.
module hb_regs
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] apb_pprot,    // protection is not checked
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,
    output logic                  irq,

    // CONFIGURATION AND CONTROL
    output window_table_t                   reg_all_windows_q,
    output logic          [  NUM_PORTS-1:0] reg_all_port_enable_q,
    output logic          [  NUM_PORTS-1:0] reg_ing_quiesce_q,
    output logic          [NUM_WINDOWS-1:0] reg_lb_close_windows_q,
    output logic                            reg_all_drain_q,
    output ace_limits_t                     reg_ace_limits_q,
    output evict_cfg_t                      reg_lb_evict_cfg_q,
    output logic          [  NUM_PORTS-1:0] reg_trk_drop_clear_q,

    // UNIT STATUS
    input logic [NUM_PORTS-1:0] ing_reg_port_idle_s0,
    input logic [NUM_PORTS-1:0] trk_reg_port_busy_s0,
    input logic [NUM_PORTS-1:0] trk_reg_drop_sticky_q,
    input logic [NUM_PORTS-1:0] rdp_reg_port_busy_s0,
    input logic                 lb_reg_window_busy_s0,

    // ERROR EVENTS
    input err_event_t [NUM_PORTS-1:0] ing_reg_err_q,
    input err_count_t [NUM_PORTS-1:0] ing_reg_err_count_q,
    input err_event_t                 trk_reg_err_q,
    input err_event_t                 lb_reg_err_q,
    input err_count_t                 lb_reg_err_count_q,
    input err_event_t                 ace_reg_err_q,
    input err_count_t                 ace_reg_err_count_q,
    input err_event_t                 snp_reg_err_q,
    input err_event_t                 rdp_reg_err_q,
    input err_count_t                 rdp_reg_err_count_q
);

  // OFFSETS
  localparam logic [APB_ADDR_W-1:0] OFS_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFS_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] OFS_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] OFS_PORT_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] OFS_QUIESCE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] OFS_DROP_STICKY = 12'h014;
  localparam logic [APB_ADDR_W-1:0] OFS_DRAIN_TIMEOUT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] OFS_LIMITS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] OFS_EVICT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] OFS_ERR_INFO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] OFS_ERR_ADDR = 12'h034;
  localparam logic [APB_ADDR_W-1:0] OFS_ERR_COUNT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] OFS_ERR_CLEAR = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] OFS_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFS_IRQ_ENABLE = 12'h044;
  localparam logic [3:0] PAGE_SHADOW = 4'h1;  // paddr[11:8] of shadow windows
  localparam logic [3:0] PAGE_ACTIVE = 4'h2;  // paddr[11:8] of active windows
  localparam logic [3:0] WIN_WORD_BASE = 4'h0;  // paddr[3:0] inside a window
  localparam logic [3:0] WIN_WORD_LIMIT = 4'h4;
  localparam logic [3:0] WIN_WORD_ATTR = 4'h8;

  // RESET VALUES AND LIMITS
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4842_0100;
  localparam logic [15:0] DRAIN_TIMEOUT_RESET = 16'd1024;
  localparam logic [15:0] IDLE_CYCLES_RESET = 16'd64;
  localparam logic [LINE_IDX_W:0] LOW_WATER_RESET = (LINE_IDX_W + 1)'(4);
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned NUM_ERR_SOURCES = NUM_PORTS + 6;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_CTRL,
    SEL_STATUS,
    SEL_PORT_ENABLE,
    SEL_QUIESCE,
    SEL_DROP_STICKY,
    SEL_DRAIN_TIMEOUT,
    SEL_LIMITS,
    SEL_EVICT,
    SEL_ERR_INFO,
    SEL_ERR_ADDR,
    SEL_ERR_COUNT,
    SEL_ERR_CLEAR,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_WIN_BASE,
    SEL_WIN_LIMIT,
    SEL_WIN_ATTR,
    SEL_ACT_BASE,
    SEL_ACT_LIMIT,
    SEL_ACT_ATTR
  } reg_sel_e;

  typedef struct packed {
    logic fatal;
    logic drop;
    logic apply_done;
    logic error;
  } irq_bits_t;

  // REGISTER IMAGES AND HELPERS
  function automatic logic [APB_DATA_W-1:0] page_image(input logic [PAGE_W-1:0] page);
    return {page, 12'h000};
  endfunction

  function automatic logic [APB_DATA_W-1:0] attr_image(input logic enable, input logic coherent,
                                                       input logic strict,
                                                       input logic [NUM_PORTS-1:0] port_mask);
    logic [APB_DATA_W-1:0] image;
    image      = '0;
    image[0]   = enable;
    image[1]   = coherent;
    image[2]   = strict;
    image[5:4] = port_mask;
    return image;
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[byte_index*8+:8] = strobe[byte_index] ? new_value[byte_index*8+:8] :
          old_value[byte_index*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [LIMIT_W-1:0] clamp_limit(input logic [LIMIT_W-1:0] value,
                                                     input int unsigned maximum);
    logic [LIMIT_W-1:0] clamped;
    if (value == '0) begin
      clamped = LIMIT_W'(1);
    end else if (32'(value) > maximum) begin
      clamped = LIMIT_W'(maximum);
    end else begin
      clamped = value;
    end
    return clamped;
  endfunction

  reg_sel_e                            access_sel_s0;
  logic          [      WIN_IDX_W-1:0] access_window_s0;
  logic                                access_s0;
  logic                                write_s0;
  logic                                refused_s0;
  logic                                write_ok_s0;
  logic          [     APB_DATA_W-1:0] read_data_s0;

  window_table_t                       shadow_windows_q;
  logic          [      NUM_PORTS-1:0] shadow_port_enable_q;
  logic          [               15:0] drain_timeout_q;
  irq_bits_t                           irq_status_q;
  irq_bits_t                           irq_enable_q;
  irq_bits_t                           irq_status_d;
  irq_bits_t                           irq_enable_d;
  irq_bits_t                           irq_set_s0;
  irq_bits_t                           irq_clear_s0;
  logic                                irq_status_en_s0;
  logic                                irq_enable_en_s0;

  logic                                apply_start_s0;
  logic                                apply_busy_s0;
  logic                                apply_rejected_q;
  logic                                apply_aborted_q;
  logic                                apply_done_q;
  err_event_t                          apply_err_q;
  logic                                quiesce_write_s0;
  logic          [      NUM_PORTS-1:0] quiesce_cmd_q;
  logic          [      NUM_PORTS-1:0] port_drained_s0;
  logic          [        EPOCH_W-1:0] reg_all_epoch_q;

  err_event_t    [NUM_ERR_SOURCES-1:0] err_source_s0;
  err_count_t    [NUM_ERR_SOURCES-1:0] err_source_count_s0;
  err_event_t                          err_info_q;
  logic                                err_overflow_q;
  logic          [               15:0] err_count_q;
  logic                                err_clear_s0;
  logic                                cause_error_s0;
  logic                                cause_drop_s0;
  logic                                cause_fatal_s0;

  logic          [     APB_DATA_W-1:0] limits_image_s0;
  // Reserved bits of the merged images are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     APB_DATA_W-1:0] limits_merged_s0;
  logic          [     APB_DATA_W-1:0] evict_merged_s0;
  logic          [     APB_DATA_W-1:0] window_merged_s0;
  logic          [     APB_DATA_W-1:0] timeout_merged_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  // ADDRESS DECODE
  always_comb begin
    access_sel_s0    = SEL_NONE;
    access_window_s0 = WIN_IDX_W'(apb_paddr[7:4]);
    unique case (apb_paddr)
      OFS_ID:            access_sel_s0 = SEL_ID;
      OFS_CTRL:          access_sel_s0 = SEL_CTRL;
      OFS_STATUS:        access_sel_s0 = SEL_STATUS;
      OFS_PORT_ENABLE:   access_sel_s0 = SEL_PORT_ENABLE;
      OFS_QUIESCE:       access_sel_s0 = SEL_QUIESCE;
      OFS_DROP_STICKY:   access_sel_s0 = SEL_DROP_STICKY;
      OFS_DRAIN_TIMEOUT: access_sel_s0 = SEL_DRAIN_TIMEOUT;
      OFS_LIMITS:        access_sel_s0 = SEL_LIMITS;
      OFS_EVICT:         access_sel_s0 = SEL_EVICT;
      OFS_ERR_INFO:      access_sel_s0 = SEL_ERR_INFO;
      OFS_ERR_ADDR:      access_sel_s0 = SEL_ERR_ADDR;
      OFS_ERR_COUNT:     access_sel_s0 = SEL_ERR_COUNT;
      OFS_ERR_CLEAR:     access_sel_s0 = SEL_ERR_CLEAR;
      OFS_IRQ_STATUS:    access_sel_s0 = SEL_IRQ_STATUS;
      OFS_IRQ_ENABLE:    access_sel_s0 = SEL_IRQ_ENABLE;
      default: begin
        if ((apb_paddr[11:8] == PAGE_SHADOW) && (int'(apb_paddr[7:4]) < NUM_WINDOWS)) begin
          unique case (apb_paddr[3:0])
            WIN_WORD_BASE:  access_sel_s0 = SEL_WIN_BASE;
            WIN_WORD_LIMIT: access_sel_s0 = SEL_WIN_LIMIT;
            WIN_WORD_ATTR:  access_sel_s0 = SEL_WIN_ATTR;
            default:        access_sel_s0 = SEL_NONE;
          endcase
        end else if ((apb_paddr[11:8] == PAGE_ACTIVE) && (int'(apb_paddr[7:4]) < NUM_WINDOWS)) begin
          unique case (apb_paddr[3:0])
            WIN_WORD_BASE:  access_sel_s0 = SEL_ACT_BASE;
            WIN_WORD_LIMIT: access_sel_s0 = SEL_ACT_LIMIT;
            WIN_WORD_ATTR:  access_sel_s0 = SEL_ACT_ATTR;
            default:        access_sel_s0 = SEL_NONE;
          endcase
        end
      end
    endcase
  end

  // ACCESS PHASE
  // Every access takes one wait state, so that no APB input reaches an APB
  // output through logic. The first access cycle decodes, writes and loads
  // the response flops. An access still waiting when reset ends is taken as
  // new in the first ordinary cycle.
  assign access_s0 = apb_psel && apb_penable && !apb_pready;
  assign write_s0 = access_s0 && apb_pwrite;
  assign refused_s0  = apply_busy_s0 && ((access_sel_s0 inside {SEL_WIN_BASE, SEL_WIN_LIMIT,
      SEL_WIN_ATTR, SEL_PORT_ENABLE}) || ((access_sel_s0 == SEL_CTRL) && apb_pstrb[0] &&
      apb_pwdata[0]));
  assign write_ok_s0 = write_s0 && !refused_s0 && (access_sel_s0 != SEL_NONE);

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
    end else begin
      apb_pready  <= access_s0;
      apb_pslverr <= access_s0 && ((access_sel_s0 == SEL_NONE) || (apb_pwrite && refused_s0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= '0;
    end else if (access_s0) begin
      apb_prdata <= read_data_s0;
    end
  end

  // COMMANDS
  assign apply_start_s0   = write_ok_s0 && (access_sel_s0 == SEL_CTRL) && apb_pstrb[0] &&
      apb_pwdata[0];
  assign quiesce_write_s0 = write_ok_s0 && (access_sel_s0 == SEL_QUIESCE) && apb_pstrb[0];
  assign err_clear_s0     = write_ok_s0 && (access_sel_s0 == SEL_ERR_CLEAR) && apb_pstrb[0] &&
      apb_pwdata[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_trk_drop_clear_q <= '0;
    end else begin
      reg_trk_drop_clear_q <= (write_ok_s0 && (access_sel_s0 == SEL_DROP_STICKY) &&
                               apb_pstrb[0]) ? apb_pwdata[NUM_PORTS-1:0] : '0;
    end
  end

  // SHADOW WINDOWS
  always_comb begin
    unique case (access_sel_s0)
      SEL_WIN_LIMIT: window_merged_s0 = page_image(shadow_windows_q[access_window_s0].limit);
      SEL_WIN_ATTR:
      window_merged_s0 = attr_image(
        shadow_windows_q[access_window_s0].enable,
        shadow_windows_q[access_window_s0].coherent,
        shadow_windows_q[access_window_s0].strict,
        shadow_windows_q[access_window_s0].port_mask
      );
      default: window_merged_s0 = page_image(shadow_windows_q[access_window_s0].base);
    endcase
    window_merged_s0 = merge_bytes(window_merged_s0, apb_pwdata, apb_pstrb);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_windows_q <= '0;
    end else if (write_ok_s0) begin
      unique case (access_sel_s0)
        SEL_WIN_BASE: shadow_windows_q[access_window_s0].base <= window_merged_s0[31:12];
        SEL_WIN_LIMIT: shadow_windows_q[access_window_s0].limit <= window_merged_s0[31:12];
        SEL_WIN_ATTR: begin
          shadow_windows_q[access_window_s0].enable    <= window_merged_s0[0];
          shadow_windows_q[access_window_s0].coherent  <= window_merged_s0[1];
          shadow_windows_q[access_window_s0].strict    <= window_merged_s0[2];
          shadow_windows_q[access_window_s0].port_mask <= window_merged_s0[5:4];
        end
        default: ;
      endcase
    end
  end

  // PLAIN REGISTERS
  assign limits_image_s0 = {
    10'h000,
    reg_ace_limits_q.write_limit,
    2'b00,
    reg_ace_limits_q.read_limit,
    2'b00,
    reg_ace_limits_q.own_limit
  };
  assign limits_merged_s0 = merge_bytes(limits_image_s0, apb_pwdata, apb_pstrb);
  assign evict_merged_s0 = merge_bytes(
      {
        10'h000, 6'(reg_lb_evict_cfg_q.low_water), reg_lb_evict_cfg_q.idle_cycles
      },
      apb_pwdata,
      apb_pstrb
  );
  assign timeout_merged_s0 = merge_bytes({16'h0000, drain_timeout_q}, apb_pwdata, apb_pstrb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_port_enable_q <= '0;
    end else if (write_ok_s0 && (access_sel_s0 == SEL_PORT_ENABLE) && apb_pstrb[0]) begin
      shadow_port_enable_q <= apb_pwdata[NUM_PORTS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_timeout_q <= DRAIN_TIMEOUT_RESET;
    end else if (write_ok_s0 && (access_sel_s0 == SEL_DRAIN_TIMEOUT)) begin
      drain_timeout_q <= timeout_merged_s0[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ace_limits_q.own_limit   <= LIMIT_W'(OWN_LIMIT_MAX);
      reg_ace_limits_q.read_limit  <= LIMIT_W'(READ_LIMIT_MAX);
      reg_ace_limits_q.write_limit <= LIMIT_W'(WRITE_LIMIT_MAX);
    end else if (write_ok_s0 && (access_sel_s0 == SEL_LIMITS)) begin
      reg_ace_limits_q.own_limit   <= clamp_limit(limits_merged_s0[5:0], OWN_LIMIT_MAX);
      reg_ace_limits_q.read_limit  <= clamp_limit(limits_merged_s0[13:8], READ_LIMIT_MAX);
      reg_ace_limits_q.write_limit <= clamp_limit(limits_merged_s0[21:16], WRITE_LIMIT_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_lb_evict_cfg_q.idle_cycles <= IDLE_CYCLES_RESET;
      reg_lb_evict_cfg_q.low_water   <= LOW_WATER_RESET;
    end else if (write_ok_s0 && (access_sel_s0 == SEL_EVICT)) begin
      reg_lb_evict_cfg_q.idle_cycles <= evict_merged_s0[15:0];
      // A low-water mark of zero would let held partial lines take every
      // line buffer with nothing left to close them, so it is raised to one.
      reg_lb_evict_cfg_q.low_water <= (LINE_IDX_W + 1)'(clamp_limit(
          evict_merged_s0[21:16], NUM_LINES
      ));
    end
  end

  // APPLY SEQUENCER
  hb_regs_apply u_apply (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apply_start_s0        (apply_start_s0),
      .shadow_windows_q      (shadow_windows_q),
      .shadow_port_enable_q  (shadow_port_enable_q),
      .quiesce_write_s0      (quiesce_write_s0),
      .quiesce_write_data_s0 (apb_pwdata[NUM_PORTS-1:0]),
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

  assign port_drained_s0 = reg_ing_quiesce_q & ing_reg_port_idle_s0 & ~trk_reg_port_busy_s0 &
      ~rdp_reg_port_busy_s0;

  // ERROR LOG
  // Source 0 wins when several records arrive in one cycle. The apply unit,
  // the tracker and the snoop responder find at most one event a cycle.
  always_comb begin
    err_source_s0[0]       = apply_err_q;
    err_source_count_s0[0] = ERR_INC_W'(apply_err_q.valid);
    for (int port = 0; port < NUM_PORTS; port++) begin
      err_source_s0[1+port]       = ing_reg_err_q[port];
      err_source_count_s0[1+port] = ing_reg_err_count_q[port];
    end
    err_source_s0[NUM_PORTS+1]       = trk_reg_err_q;
    err_source_count_s0[NUM_PORTS+1] = ERR_INC_W'(trk_reg_err_q.valid);
    err_source_s0[NUM_PORTS+2]       = lb_reg_err_q;
    err_source_count_s0[NUM_PORTS+2] = lb_reg_err_count_q;
    err_source_s0[NUM_PORTS+3]       = ace_reg_err_q;
    err_source_count_s0[NUM_PORTS+3] = ace_reg_err_count_q;
    err_source_s0[NUM_PORTS+4]       = snp_reg_err_q;
    err_source_count_s0[NUM_PORTS+4] = ERR_INC_W'(snp_reg_err_q.valid);
    err_source_s0[NUM_PORTS+5]       = rdp_reg_err_q;
    err_source_count_s0[NUM_PORTS+5] = rdp_reg_err_count_q;
  end

  hb_regs_errlog #(
      .NUM_SOURCES(NUM_ERR_SOURCES)
  ) u_errlog (
      .clk           (clk),
      .rst_n         (rst_n),
      .event_q       (err_source_s0),
      .event_count_q (err_source_count_s0),
      .clear_s0      (err_clear_s0),
      .err_info_q    (err_info_q),
      .err_overflow_q(err_overflow_q),
      .err_count_q   (err_count_q),
      .cause_error_s0(cause_error_s0),
      .cause_drop_s0 (cause_drop_s0),
      .cause_fatal_s0(cause_fatal_s0)
  );

  // INTERRUPT
  always_comb begin
    irq_set_s0            = '0;
    irq_set_s0.error      = cause_error_s0;
    irq_set_s0.apply_done = apply_done_q;
    irq_set_s0.drop       = cause_drop_s0;
    irq_set_s0.fatal      = cause_fatal_s0;
    irq_clear_s0          = '0;
    if (write_ok_s0 && (access_sel_s0 == SEL_IRQ_STATUS) && apb_pstrb[0]) begin
      irq_clear_s0 = apb_pwdata[IRQ_W-1:0];
    end
    // A cause in the same cycle as its clear stays pending
    irq_status_d = (irq_status_q & ~irq_clear_s0) | irq_set_s0;
    irq_enable_d = irq_enable_q;
    if (irq_enable_en_s0) begin
      irq_enable_d = apb_pwdata[IRQ_W-1:0];
    end
  end

  assign irq_status_en_s0 = (irq_set_s0 != '0) || (irq_clear_s0 != '0);
  assign irq_enable_en_s0 = write_ok_s0 && (access_sel_s0 == SEL_IRQ_ENABLE) && apb_pstrb[0];

  // The line is a function of status and enable, so it loads only with them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq          <= 1'b0;
    end else begin
      if (irq_status_en_s0) irq_status_q <= irq_status_d;
      if (irq_enable_en_s0) irq_enable_q <= irq_enable_d;
      if (irq_status_en_s0 || irq_enable_en_s0) irq <= |(irq_status_d & irq_enable_d);
    end
  end

  // READ DATA
  always_comb begin
    read_data_s0 = '0;
    unique case (access_sel_s0)
      SEL_ID: read_data_s0 = ID_VALUE;
      SEL_STATUS: begin
        read_data_s0[0]     = apply_busy_s0;
        read_data_s0[1]     = apply_rejected_q;
        read_data_s0[2]     = apply_aborted_q;
        read_data_s0[5:4]   = reg_ing_quiesce_q;
        read_data_s0[9:8]   = port_drained_s0;
        read_data_s0[23:16] = reg_all_epoch_q;
      end
      SEL_PORT_ENABLE: begin
        read_data_s0[1:0]   = shadow_port_enable_q;
        read_data_s0[17:16] = reg_all_port_enable_q;
      end
      SEL_QUIESCE: read_data_s0[1:0] = quiesce_cmd_q;
      SEL_DROP_STICKY: read_data_s0[1:0] = trk_reg_drop_sticky_q;
      SEL_DRAIN_TIMEOUT: read_data_s0[15:0] = drain_timeout_q;
      SEL_LIMITS: read_data_s0 = limits_image_s0;
      SEL_EVICT: begin
        read_data_s0[15:0]  = reg_lb_evict_cfg_q.idle_cycles;
        read_data_s0[21:16] = 6'(reg_lb_evict_cfg_q.low_water);
      end
      SEL_ERR_INFO: begin
        read_data_s0[0]     = err_info_q.valid;
        read_data_s0[7:4]   = err_info_q.code;
        read_data_s0[8]     = err_info_q.port;
        read_data_s0[15:12] = 4'(err_info_q.id);
        read_data_s0[16]    = err_overflow_q;
      end
      SEL_ERR_ADDR: read_data_s0 = err_info_q.addr;
      SEL_ERR_COUNT: read_data_s0[15:0] = err_count_q;
      SEL_IRQ_STATUS: read_data_s0[IRQ_W-1:0] = irq_status_q;
      SEL_IRQ_ENABLE: read_data_s0[IRQ_W-1:0] = irq_enable_q;
      SEL_WIN_BASE: read_data_s0 = page_image(shadow_windows_q[access_window_s0].base);
      SEL_WIN_LIMIT: read_data_s0 = page_image(shadow_windows_q[access_window_s0].limit);
      SEL_WIN_ATTR:
      read_data_s0 = attr_image(
        shadow_windows_q[access_window_s0].enable,
        shadow_windows_q[access_window_s0].coherent,
        shadow_windows_q[access_window_s0].strict,
        shadow_windows_q[access_window_s0].port_mask
      );
      SEL_ACT_BASE: read_data_s0 = page_image(reg_all_windows_q[access_window_s0].base);
      SEL_ACT_LIMIT: read_data_s0 = page_image(reg_all_windows_q[access_window_s0].limit);
      SEL_ACT_ATTR:
      read_data_s0 = attr_image(
        reg_all_windows_q[access_window_s0].enable,
        reg_all_windows_q[access_window_s0].coherent,
        reg_all_windows_q[access_window_s0].strict,
        reg_all_windows_q[access_window_s0].port_mask
      );
      default: read_data_s0 = '0;
    endcase
  end

endmodule
