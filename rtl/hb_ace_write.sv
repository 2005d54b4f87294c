// AW issue, WriteBack data streaming and B routing of the ACE engine.
module hb_ace_write
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACE AW, W, B AND WACK
    output logic                  ace_awvalid,
    input  logic                  ace_awready,
    output logic [  ACE_ID_W-1:0] ace_awid,
    output logic [    ADDR_W-1:0] ace_awaddr,
    output logic [           7:0] ace_awlen,
    output logic [           2:0] ace_awsize,
    output logic [           1:0] ace_awburst,
    output logic                  ace_awlock,
    output logic [           3:0] ace_awcache,
    output logic [           2:0] ace_awprot,
    output logic [           2:0] ace_awsnoop,
    output logic [           1:0] ace_awdomain,
    output logic [           1:0] ace_awbar,
    output logic                  ace_wvalid,
    input  logic                  ace_wready,
    output logic [ACE_DATA_W-1:0] ace_wdata,
    output logic [ACE_STRB_W-1:0] ace_wstrb,
    output logic                  ace_wlast,
    input  logic                  ace_bvalid,
    output logic                  ace_bready,
    input  logic [  ACE_ID_W-1:0] ace_bid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [           1:0] ace_bresp,     // only bit 1 tells an error
    // verilator lint_on UNUSEDSIGNAL
    output logic                  ace_wack,

    // LINE WRITES
    input  logic     lb_ace_wr_valid_s0,
    input  wr_req_t  lb_ace_wr_q,
    output logic     ace_lb_wr_ready_s0,
    output logic     ace_lb_wr_resp_valid_q,
    output wr_resp_t ace_lb_wr_resp_q,

    // LINE RAM READS
    output logic                     ace_lb_ram_rd_valid_s0,
    output ram_rd_t                  ace_lb_ram_rd_s0,
    input  logic                     lb_ace_ram_rd_ready_s0,
    input  logic                     lb_ace_ram_data_valid_s1,
    input  logic    [ACE_DATA_W-1:0] lb_ace_ram_data_s1,

    // READ INTERLOCK
    input logic rdp_acw_wr_hold_s0,  // a read of the line is open

    // LIMITS AND LINE INTERLOCK
    input  logic [  LIMIT_W-1:0] reg_acw_write_limit_q,
    input  logic [NUM_LINES-1:0] acr_acw_line_busy_q,    // ownership request open
    output logic [NUM_LINES-1:0] acw_acr_line_busy_q,    // write transaction open

    // CHECKER VIEW
    output logic [LIMIT_W-1:0] acw_write_count_q,
    output logic               acw_wbuf_room_s1,

    output err_event_t acw_ace_err_s0
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned WBUF_BEATS = 8;
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_BEATS + 1);
  localparam logic [7:0] LINE_LEN = 8'(WORDS_PER_LINE - 1);
  localparam logic [2:0] LINE_WORD_SIZE = 3'($clog2(ACE_STRB_W));
  localparam logic [WORD_IDX_W-1:0] LAST_WORD = WORD_IDX_W'(WORDS_PER_LINE - 1);

  typedef struct packed {
    logic [ACE_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [3:0]          cache;
    logic [2:0]          snoop;
    logic [1:0]          domain;
  } aw_cmd_t;

  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    logic [NUM_LINES-1:0]  line_onehot;
    logic                  pending;
    logic [LINE_BYTES-1:0] strb;
  } w_job_t;

  typedef struct packed {
    logic [ACE_STRB_W-1:0] strb;
    logic                  last;
  } w_tag_t;

  typedef struct packed {
    logic [ACE_DATA_W-1:0] data;
    logic [ACE_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  // LIMIT
  logic [LIMIT_W-1:0] write_count_q;
  logic [LIMIT_W-1:0] write_limit_s0;
  logic               write_room_s0;

  always_comb begin
    write_limit_s0 = reg_acw_write_limit_q;
    if (write_limit_s0 == '0) write_limit_s0 = LIMIT_W'(1);
    if (write_limit_s0 > LIMIT_W'(WRITE_LIMIT_MAX)) write_limit_s0 = LIMIT_W'(WRITE_LIMIT_MAX);
  end

  assign write_room_s0 = write_count_q < write_limit_s0;

  // AW ACCEPT
  logic    [NUM_LINES-1:0] wr_open_q;
  logic                    job_room_s0;
  logic                    wr_has_data_s0;
  logic                    aw_free_s0;
  logic                    aw_issue_s0;
  logic                    aw_valid_q;
  aw_cmd_t                 aw_q;
  aw_cmd_t                 aw_next_s0;

  assign wr_has_data_s0 = (lb_ace_wr_q.op != WR_EVICT);
  // A request is taken only into an empty AW register, so AWREADY never
  // reaches the line buffer's state logic in the same cycle. One AW every two
  // cycles is ample, since a line write carries four W beats.
  assign aw_free_s0 = !aw_valid_q;
  assign ace_lb_wr_ready_s0 = aw_free_s0 && write_room_s0 && (job_room_s0 || !wr_has_data_s0) &&
      !rdp_acw_wr_hold_s0 && !wr_open_q[lb_ace_wr_q.line] && !acr_acw_line_busy_q[lb_ace_wr_q.line];
  assign aw_issue_s0 = lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0;

  always_comb begin
    aw_next_s0      = '0;
    aw_next_s0.id   = {1'b0, ACE_IDX_W'(lb_ace_wr_q.line)};
    aw_next_s0.addr = {lb_ace_wr_q.line_addr, LINE_OFS_W'(0)};
    case (lb_ace_wr_q.op)
      WR_EVICT: begin
        aw_next_s0.cache  = 4'b1111;
        aw_next_s0.snoop  = AWSNOOP_EVICT;
        aw_next_s0.domain = DOMAIN_INNER_SHAREABLE;
      end
      WR_WRITE_NO_SNOOP: begin
        aw_next_s0.cache  = 4'b0011;
        aw_next_s0.snoop  = AWSNOOP_WRITE_NO_SNOOP;
        aw_next_s0.domain = DOMAIN_NON_SHAREABLE;
      end
      default: begin
        aw_next_s0.cache  = 4'b1111;
        aw_next_s0.snoop  = AWSNOOP_WRITE_BACK;
        aw_next_s0.domain = DOMAIN_INNER_SHAREABLE;
      end
    endcase
  end

  // AW REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_issue_s0) begin
      aw_valid_q <= 1'b1;
    end else if (ace_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q <= '0;
    end else if (aw_issue_s0) begin
      aw_q <= aw_next_s0;
    end
  end

  assign ace_awvalid  = aw_valid_q;
  assign ace_awid     = aw_q.id;
  assign ace_awaddr   = aw_q.addr;
  assign ace_awlen    = LINE_LEN;
  assign ace_awsize   = LINE_WORD_SIZE;
  assign ace_awburst  = BURST_INCR;
  assign ace_awlock   = 1'b0;
  assign ace_awcache  = aw_q.cache;
  assign ace_awprot   = 3'b000;
  assign ace_awsnoop  = aw_q.snoop;
  assign ace_awdomain = aw_q.domain;
  assign ace_awbar    = 2'b00;

  // W JOB QUEUE
  w_job_t                 job_in_s0;
  logic                   job_valid_s0;
  w_job_t                 job_head_s0;
  logic                   job_pop_s0;
  // verilator lint_off UNUSEDSIGNAL
  logic   [JOB_CNT_W-1:0] job_count_q;  // room is taken from in_ready
  // verilator lint_on UNUSEDSIGNAL

  assign job_in_s0.line        = lb_ace_wr_q.line;
  assign job_in_s0.line_onehot = NUM_LINES'(1) << lb_ace_wr_q.line;
  assign job_in_s0.pending     = (lb_ace_wr_q.op == WR_WRITE_NO_SNOOP);
  assign job_in_s0.strb        = job_in_s0.pending ? lb_ace_wr_q.strb : '1;

  hb_fifo #(
      .WIDTH($bits(w_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_issue_s0 && wr_has_data_s0),
      .in_ready (job_room_s0),
      .in_data  (job_in_s0),
      .out_valid(job_valid_s0),
      .out_ready(job_pop_s0),
      .out_data (job_head_s0),
      .count_q  (job_count_q)
  );

  // LINE RAM READS
  // A word is read only when the W buffer has room for it counting the read
  // still in flight, so a stalled W channel never holds the RAM read port.
  logic   [WORD_IDX_W-1:0] word_q;
  logic   [WBUF_CNT_W-1:0] wbuf_count_q;
  logic                    wbuf_room_s0;
  logic                    ram_fire_s0;
  logic                    ram_inflight_q;
  w_tag_t                  ram_tag_q;

  assign wbuf_room_s0 = (wbuf_count_q + WBUF_CNT_W'(ram_inflight_q)) < WBUF_CNT_W'(WBUF_BEATS);
  assign ace_lb_ram_rd_valid_s0 = job_valid_s0 && wbuf_room_s0;
  assign ace_lb_ram_rd_s0.line = job_head_s0.line;
  assign ace_lb_ram_rd_s0.line_onehot = job_head_s0.line_onehot;
  assign ace_lb_ram_rd_s0.word = word_q;
  assign ace_lb_ram_rd_s0.pending = job_head_s0.pending;
  assign ram_fire_s0 = ace_lb_ram_rd_valid_s0 && lb_ace_ram_rd_ready_s0;
  assign job_pop_s0 = ram_fire_s0 && (word_q == LAST_WORD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (ram_fire_s0) begin
      word_q <= word_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_inflight_q <= 1'b0;
    end else begin
      ram_inflight_q <= ram_fire_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_tag_q <= '0;
    end else if (ram_fire_s0) begin
      ram_tag_q.strb <= job_head_s0.strb[word_q*ACE_STRB_W+:ACE_STRB_W];
      ram_tag_q.last <= (word_q == LAST_WORD);
    end
  end

  // W BUFFER
  w_beat_t wbuf_in_s1;
  logic    wbuf_valid_s0;
  w_beat_t wbuf_head_s0;
  logic    w_fire_s0;

  assign wbuf_in_s1.data = lb_ace_ram_data_s1;
  assign wbuf_in_s1.strb = ram_tag_q.strb;
  assign wbuf_in_s1.last = ram_tag_q.last;

  hb_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(WBUF_BEATS)
  ) u_wbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lb_ace_ram_data_valid_s1),
      .in_ready (acw_wbuf_room_s1),
      .in_data  (wbuf_in_s1),
      .out_valid(wbuf_valid_s0),
      .out_ready(w_fire_s0),
      .out_data (wbuf_head_s0),
      .count_q  (wbuf_count_q)
  );

  // W CHANNEL
  // A beat is offered as soon as it is buffered, without waiting for the AW
  // handshake, because the interconnect may hold AWREADY until it sees WVALID.
  // Jobs are pushed when the AW register loads, so W order is AW order.
  assign ace_wvalid = wbuf_valid_s0;
  assign ace_wdata  = wbuf_head_s0.data;
  assign ace_wstrb  = wbuf_head_s0.strb;
  assign ace_wlast  = wbuf_valid_s0 && wbuf_head_s0.last;  // low, not X, while the buffer is empty
  assign w_fire_s0  = ace_wvalid && ace_wready;

  // B ACCEPT
  logic bready_q;
  logic b_fire_s0;
  logic [LINE_IDX_W-1:0] b_line_s0;
  logic b_known_s0;
  logic b_done_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign ace_bready = bready_q;
  assign b_fire_s0  = ace_bvalid && bready_q;
  assign b_line_s0  = ace_bid[LINE_IDX_W-1:0];
  assign b_known_s0 = is_line_id(ace_bid) && wr_open_q[b_line_s0];
  assign b_done_s0  = b_fire_s0 && b_known_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ace_lb_wr_resp_valid_q <= 1'b0;
      ace_wack               <= 1'b0;
    end else begin
      ace_lb_wr_resp_valid_q <= b_done_s0;
      ace_wack               <= b_fire_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ace_lb_wr_resp_q <= '0;
    end else if (b_done_s0) begin
      ace_lb_wr_resp_q.line_onehot <= NUM_LINES'(1) << b_line_s0;
      ace_lb_wr_resp_q.err_onehot  <= ace_bresp[1] ? (NUM_LINES'(1) << b_line_s0) : '0;
    end
  end

  // OPEN WRITES
  for (genvar line = 0; line < NUM_LINES; line++) begin : g_open
    logic set_s0;
    logic clear_s0;

    assign set_s0   = aw_issue_s0 && (lb_ace_wr_q.line == LINE_IDX_W'(line));
    assign clear_s0 = b_done_s0 && (b_line_s0 == LINE_IDX_W'(line));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_open_q[line] <= 1'b0;
      end else if (set_s0 || clear_s0) begin
        wr_open_q[line] <= set_s0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
    end else if (aw_issue_s0 != b_done_s0) begin
      write_count_q <= aw_issue_s0 ? write_count_q + 1'b1 : write_count_q - 1'b1;
    end
  end

  assign acw_acr_line_busy_q = wr_open_q;
  assign acw_write_count_q   = write_count_q;

  // ERRORS
  always_comb begin
    acw_ace_err_s0      = '0;
    acw_ace_err_s0.addr = ADDR_W'(ace_bid);
    if (b_fire_s0 && !b_known_s0) begin
      acw_ace_err_s0.valid = 1'b1;
      acw_ace_err_s0.code  = ERR_UNKNOWN_ID;
    end
  end

endmodule
