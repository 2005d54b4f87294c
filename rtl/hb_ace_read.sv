// AR issue, R beat routing and RACK ordering of the ACE engine.
module hb_ace_read
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACE AR, R AND RACK
    output logic                  ace_arvalid,
    input  logic                  ace_arready,
    output logic [  ACE_ID_W-1:0] ace_arid,
    output logic [    ADDR_W-1:0] ace_araddr,
    output logic [           7:0] ace_arlen,
    output logic [           2:0] ace_arsize,
    output logic [           1:0] ace_arburst,
    output logic                  ace_arlock,
    output logic [           3:0] ace_arcache,
    output logic [           2:0] ace_arprot,
    output logic [           3:0] ace_arsnoop,
    output logic [           1:0] ace_ardomain,
    output logic [           1:0] ace_arbar,
    input  logic                  ace_rvalid,
    output logic                  ace_rready,
    input  logic [  ACE_ID_W-1:0] ace_rid,
    input  logic [ACE_DATA_W-1:0] ace_rdata,
    input  logic [           3:0] ace_rresp,
    input  logic                  ace_rlast,
    output logic                  ace_rack,

    // OWNERSHIP REQUESTS AND FILLS
    input  logic                     lb_ace_own_valid_q,
    input  own_req_t                 lb_ace_own_q,
    output logic                     ace_lb_own_ready_s0,
    output logic                     ace_lb_fill_valid_q,
    output fill_t                    ace_lb_fill_q,
    input  logic     [NUM_LINES-1:0] lb_ace_rack_ok_s0,

    // DEVICE READS
    input  logic     rdp_ace_ar_valid_q,
    input  rd_ar_t   rdp_ace_ar_q,
    output logic     ace_rdp_ar_ready_s0,
    output logic     ace_rdp_r_valid_q,
    output rd_beat_t ace_rdp_r_q,
    input  logic     rdp_acr_own_hold_s0,  // a read of the line is open

    // LIMITS AND LINE INTERLOCK
    input  logic                 reg_acr_drain_q,
    input  logic [  LIMIT_W-1:0] reg_acr_own_limit_q,
    input  logic [  LIMIT_W-1:0] reg_acr_read_limit_q,
    input  logic [NUM_LINES-1:0] acw_acr_line_busy_q,   // write transaction open
    output logic [NUM_LINES-1:0] acr_acw_line_busy_q,   // ownership request open

    // CHECKER VIEW
    output logic [LIMIT_W-1:0] acr_own_count_q,
    output logic [LIMIT_W-1:0] acr_read_count_q,
    output logic               acr_rack_room_s0,

    output err_event_t acr_ace_err_s0
);

  localparam int unsigned RACK_DEPTH = OWN_LIMIT_MAX + READ_LIMIT_MAX;
  localparam int unsigned RACK_CNT_W = $clog2(RACK_DEPTH + 1);
  localparam int unsigned BEAT_W = 8;
  localparam logic [BEAT_W-1:0] OWN_LEN = BEAT_W'(WORDS_PER_LINE - 1);
  localparam logic [2:0] LINE_WORD_SIZE = 3'($clog2(ACE_STRB_W));

  typedef struct packed {
    logic [ACE_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [BEAT_W-1:0]   len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [3:0]          snoop;
    logic [1:0]          domain;
  } ar_cmd_t;

  typedef struct packed {
    logic                 read;   // class 1
    logic [ACE_IDX_W-1:0] index;
    logic                 err;
  } rack_entry_t;

  // LIMITS
  function automatic logic [LIMIT_W-1:0] limit_of(input logic [LIMIT_W-1:0] value,
                                                  input logic [LIMIT_W-1:0] maximum);
    if (value == '0) return LIMIT_W'(1);
    if (value > maximum) return maximum;
    return value;
  endfunction

  logic [LIMIT_W-1:0] own_count_q;
  logic [LIMIT_W-1:0] read_count_q;
  logic               own_room_s0;
  logic               read_room_s0;

  assign own_room_s0  = own_count_q < limit_of(reg_acr_own_limit_q, LIMIT_W'(OWN_LIMIT_MAX));
  assign read_room_s0 = read_count_q < limit_of(reg_acr_read_limit_q, LIMIT_W'(READ_LIMIT_MAX));

  // AR ARBITRATION
  logic    [NUM_LINES-1:0] own_open_q;
  logic                    own_ok_s0;
  logic                    read_ok_s0;
  logic                    own_pick_s0;
  logic                    ar_free_s0;
  logic                    own_issue_s0;
  logic                    read_issue_s0;
  logic                    ar_valid_q;
  ar_cmd_t                 ar_q;
  ar_cmd_t                 ar_next_s0;

  assign own_ok_s0 = lb_ace_own_valid_q && own_room_s0 && !rdp_acr_own_hold_s0 &&
      !own_open_q[lb_ace_own_q.line] && !acw_acr_line_busy_q[lb_ace_own_q.line];
  assign read_ok_s0 = rdp_ace_ar_valid_q && read_room_s0;
  assign own_pick_s0 = own_ok_s0 && (reg_acr_drain_q || !read_ok_s0);
  assign ar_free_s0 = !ar_valid_q || ace_arready;

  assign ace_lb_own_ready_s0 = ar_free_s0 && own_pick_s0;
  assign ace_rdp_ar_ready_s0 = ar_free_s0 && read_ok_s0 && !own_pick_s0;
  assign own_issue_s0 = lb_ace_own_valid_q && ace_lb_own_ready_s0;
  assign read_issue_s0 = rdp_ace_ar_valid_q && ace_rdp_ar_ready_s0;

  always_comb begin
    ar_next_s0 = '0;
    if (own_pick_s0) begin
      ar_next_s0.id = {1'b0, ACE_IDX_W'(lb_ace_own_q.line)};
      ar_next_s0.addr = {lb_ace_own_q.line_addr, LINE_OFS_W'(0)};
      ar_next_s0.len = OWN_LEN;
      ar_next_s0.size = LINE_WORD_SIZE;
      ar_next_s0.burst = BURST_INCR;
      ar_next_s0.cache = 4'b1111;
      ar_next_s0.domain = DOMAIN_INNER_SHAREABLE;
      ar_next_s0.snoop  = (lb_ace_own_q.op == OWN_MAKE_UNIQUE) ?
          ARSNOOP_MAKE_UNIQUE : ARSNOOP_READ_UNIQUE;
    end else begin
      ar_next_s0.id    = {1'b1, ACE_IDX_W'(rdp_ace_ar_q.slot)};
      ar_next_s0.addr  = rdp_ace_ar_q.addr;
      ar_next_s0.len   = rdp_ace_ar_q.len;
      ar_next_s0.size  = rdp_ace_ar_q.size;
      ar_next_s0.burst = rdp_ace_ar_q.burst;
      if (rdp_ace_ar_q.coherent) begin
        ar_next_s0.cache  = 4'b1111;
        ar_next_s0.domain = DOMAIN_INNER_SHAREABLE;
        ar_next_s0.snoop  = ARSNOOP_READ_ONCE;
      end else begin
        ar_next_s0.cache  = 4'b0011;
        ar_next_s0.domain = DOMAIN_NON_SHAREABLE;
        ar_next_s0.snoop  = ARSNOOP_READ_NO_SNOOP;
      end
    end
  end

  // AR REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free_s0) begin
      ar_valid_q <= own_issue_s0 || read_issue_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q <= '0;
    end else if (own_issue_s0 || read_issue_s0) begin
      ar_q <= ar_next_s0;
    end
  end

  assign ace_arvalid  = ar_valid_q;
  assign ace_arid     = ar_q.id;
  assign ace_araddr   = ar_q.addr;
  assign ace_arlen    = ar_q.len;
  assign ace_arsize   = ar_q.size;
  assign ace_arburst  = ar_q.burst;
  assign ace_arlock   = 1'b0;
  assign ace_arcache  = ar_q.cache;
  assign ace_arprot   = 3'b000;
  assign ace_arsnoop  = ar_q.snoop;
  assign ace_ardomain = ar_q.domain;
  assign ace_arbar    = 2'b00;

  // R ACCEPT
  // RREADY is a reset-released constant so that no device or line state can
  // ever stall the R channel.
  logic rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign ace_rready = rready_q;

  // R BEAT LOOKUP
  logic    [   NUM_LINES-1:0]                 own_active_q;
  own_op_e [   NUM_LINES-1:0]                 own_op_q;
  logic    [   NUM_LINES-1:0][WORD_IDX_W-1:0] own_beat_q;
  logic    [   NUM_LINES-1:0]                 own_err_q;
  logic    [   NUM_LINES-1:0]                 own_dirty_q;
  logic    [NUM_RD_SLOTS-1:0]                 slot_active_q;
  logic    [NUM_RD_SLOTS-1:0][    BEAT_W-1:0] slot_len_q;
  logic    [NUM_RD_SLOTS-1:0][    BEAT_W-1:0] slot_beat_q;

  logic                                       r_fire_s0;
  logic                                       r_read_s0;
  logic    [  LINE_IDX_W-1:0]                 r_line_s0;
  logic    [   RD_SLOT_W-1:0]                 r_slot_s0;
  logic                                       r_known_s0;
  logic                                       r_last_s0;
  logic                                       r_own_err_s0;
  logic                                       r_own_dirty_s0;
  logic    [  WORD_IDX_W-1:0]                 r_own_beat_s0;
  logic    [      BEAT_W-1:0]                 r_slot_beat_s0;

  assign r_fire_s0 = ace_rvalid && rready_q;
  assign r_read_s0 = ace_rid[ACE_ID_W-1];
  assign r_line_s0 = ace_rid[LINE_IDX_W-1:0];
  assign r_slot_s0 = ace_rid[RD_SLOT_W-1:0];
  assign r_own_beat_s0 = own_beat_q[r_line_s0];
  assign r_slot_beat_s0 = slot_beat_q[r_slot_s0];
  assign r_own_err_s0 = own_err_q[r_line_s0] || ace_rresp[1];
  assign r_own_dirty_s0 = own_dirty_q[r_line_s0] || ace_rresp[RRESP_PASS_DIRTY];

  always_comb begin
    if (r_read_s0) begin
      r_known_s0 = slot_active_q[r_slot_s0] && (ace_rid[ACE_IDX_W-1:RD_SLOT_W] == '0);
      r_last_s0  = (r_slot_beat_s0 == slot_len_q[r_slot_s0]);
    end else begin
      r_known_s0 = own_active_q[r_line_s0] && is_line_id(ace_rid);
      r_last_s0  = (own_op_q[r_line_s0] == OWN_MAKE_UNIQUE) ||
          (r_own_beat_s0 == WORD_IDX_W'(WORDS_PER_LINE - 1));
    end
  end

  // OWNERSHIP TRANSACTION STATE
  logic own_beat_s0;

  assign own_beat_s0 = r_fire_s0 && r_known_s0 && !r_read_s0;

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_own
    logic issue_s0;
    logic beat_s0;

    assign issue_s0 = own_issue_s0 && (lb_ace_own_q.line == LINE_IDX_W'(line));
    assign beat_s0  = own_beat_s0 && (r_line_s0 == LINE_IDX_W'(line));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        own_active_q[line] <= 1'b0;
        own_op_q[line]     <= OWN_READ_UNIQUE;
        own_beat_q[line]   <= '0;
        own_err_q[line]    <= 1'b0;
        own_dirty_q[line]  <= 1'b0;
      end else if (issue_s0) begin
        own_active_q[line] <= 1'b1;
        own_op_q[line]     <= lb_ace_own_q.op;
        own_beat_q[line]   <= '0;
        own_err_q[line]    <= 1'b0;
        own_dirty_q[line]  <= 1'b0;
      end else if (beat_s0) begin
        own_active_q[line] <= !r_last_s0;
        own_beat_q[line]   <= r_own_beat_s0 + 1'b1;
        own_err_q[line]    <= r_own_err_s0;
        own_dirty_q[line]  <= r_own_dirty_s0;
      end
    end
  end

  // READ TRANSACTION STATE
  logic slot_beat_s0;

  assign slot_beat_s0 = r_fire_s0 && r_known_s0 && r_read_s0;

  for (genvar slot = 0; slot < NUM_RD_SLOTS; slot++) begin : g_slot
    logic issue_s0;
    logic beat_s0;

    assign issue_s0 = read_issue_s0 && (rdp_ace_ar_q.slot == RD_SLOT_W'(slot));
    assign beat_s0  = slot_beat_s0 && (r_slot_s0 == RD_SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_active_q[slot] <= 1'b0;
        slot_len_q[slot]    <= '0;
        slot_beat_q[slot]   <= '0;
      end else if (issue_s0) begin
        slot_active_q[slot] <= 1'b1;
        slot_len_q[slot]    <= rdp_ace_ar_q.len;
        slot_beat_q[slot]   <= '0;
      end else if (beat_s0) begin
        slot_active_q[slot] <= !r_last_s0;
        slot_beat_q[slot]   <= r_slot_beat_s0 + 1'b1;
      end
    end
  end

  // FILL AND READ BEAT OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ace_lb_fill_valid_q <= 1'b0;
      ace_rdp_r_valid_q   <= 1'b0;
    end else begin
      ace_lb_fill_valid_q <= own_beat_s0;
      ace_rdp_r_valid_q   <= slot_beat_s0;
    end
  end

  // Beat payloads are qualified by their valid flops and carry no reset.
  always_ff @(posedge clk) begin
    if (own_beat_s0) begin
      ace_lb_fill_q.line        <= r_line_s0;
      ace_lb_fill_q.line_onehot <= NUM_LINES'(1) << r_line_s0;
      ace_lb_fill_q.word        <= r_own_beat_s0;
      ace_lb_fill_q.data        <= ace_rdata;
      ace_lb_fill_q.has_data    <= (own_op_q[r_line_s0] == OWN_READ_UNIQUE);
      ace_lb_fill_q.last        <= r_last_s0;
      ace_lb_fill_q.err_onehot  <= r_own_err_s0 ? (NUM_LINES'(1) << r_line_s0) : '0;
      ace_lb_fill_q.pass_dirty  <= r_own_dirty_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_beat_s0) begin
      ace_rdp_r_q.slot <= r_slot_s0;
      ace_rdp_r_q.data <= ace_rdata;
      ace_rdp_r_q.resp <= axi_resp_e'(ace_rresp[1:0]);
      ace_rdp_r_q.last <= r_last_s0;
    end
  end

  // RACK ORDER
  logic                         rack_push_s0;
  rack_entry_t                  rack_in_s0;
  logic                         rack_head_valid_s0;
  rack_entry_t                  rack_head_s0;
  logic                         rack_fire_s0;
  // verilator lint_off UNUSEDSIGNAL
  logic        [RACK_CNT_W-1:0] rack_count_q;  // room is taken from in_ready
  // verilator lint_on UNUSEDSIGNAL
  logic                         rack_q;

  assign rack_push_s0     = r_fire_s0 && r_known_s0 && r_last_s0;
  assign rack_in_s0.read  = r_read_s0;
  assign rack_in_s0.index = ace_rid[ACE_IDX_W-1:0];
  assign rack_in_s0.err   = !r_read_s0 && r_own_err_s0;

  hb_fifo #(
      .WIDTH($bits(rack_entry_t)),
      .DEPTH(RACK_DEPTH)
  ) u_rack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rack_push_s0),
      .in_ready (acr_rack_room_s0),
      .in_data  (rack_in_s0),
      .out_valid(rack_head_valid_s0),
      .out_ready(rack_fire_s0),
      .out_data (rack_head_s0),
      .count_q  (rack_count_q)
  );

  // An ownership RACK waits until the line buffer has committed every write
  // that was eligible at the response, because the interconnect may snoop the
  // line as soon as RACK is seen.
  assign rack_fire_s0 = rack_head_valid_s0 && (rack_head_s0.read || rack_head_s0.err ||
      lb_ace_rack_ok_s0[rack_head_s0.index[LINE_IDX_W-1:0]]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rack_q <= 1'b0;
    end else begin
      rack_q <= rack_fire_s0;
    end
  end

  assign ace_rack = rack_q;

  // OUTSTANDING COUNTS
  logic own_rack_s0;
  logic read_rack_s0;

  assign own_rack_s0  = rack_fire_s0 && !rack_head_s0.read;
  assign read_rack_s0 = rack_fire_s0 && rack_head_s0.read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_count_q <= '0;
    end else if (own_issue_s0 != own_rack_s0) begin
      own_count_q <= own_issue_s0 ? own_count_q + 1'b1 : own_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
    end else if (read_issue_s0 != read_rack_s0) begin
      read_count_q <= read_issue_s0 ? read_count_q + 1'b1 : read_count_q - 1'b1;
    end
  end

  // A line stays open from its ownership AR until its RACK.
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_open
    logic set_s0;
    logic clear_s0;

    assign set_s0   = own_issue_s0 && (lb_ace_own_q.line == LINE_IDX_W'(line));
    assign clear_s0 = own_rack_s0 && (rack_head_s0.index == ACE_IDX_W'(line));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        own_open_q[line] <= 1'b0;
      end else if (set_s0 || clear_s0) begin
        own_open_q[line] <= set_s0;
      end
    end
  end

  assign acr_acw_line_busy_q = own_open_q;
  assign acr_own_count_q     = own_count_q;
  assign acr_read_count_q    = read_count_q;

  // ERRORS
  always_comb begin
    acr_ace_err_s0      = '0;
    acr_ace_err_s0.addr = ADDR_W'(ace_rid);
    if (r_fire_s0 && !r_known_s0) begin
      acr_ace_err_s0.valid = 1'b1;
      acr_ace_err_s0.code  = ERR_UNKNOWN_ID;
    end else if (r_fire_s0 && (ace_rlast != r_last_s0)) begin
      acr_ace_err_s0.valid = 1'b1;
      acr_ace_err_s0.code  = ERR_RLAST;
    end
  end

endmodule
