// Channel, limit and ordering checks for hb_ace_master.
// verilator lint_off SYNCASYNCNET
// verilator lint_off UNUSEDSIGNAL
// Reset is sampled by the counters and the disable clauses alike, and only a
// few fields of the beat and response structs are checked.
module hb_ace_master_checker
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  ace_arvalid,
    input logic                  ace_arready,
    input logic [  ACE_ID_W-1:0] ace_arid,
    input logic [    ADDR_W-1:0] ace_araddr,
    input logic [           7:0] ace_arlen,
    input logic [           2:0] ace_arsize,
    input logic [           1:0] ace_arburst,
    input logic [           3:0] ace_arcache,
    input logic [           3:0] ace_arsnoop,
    input logic [           1:0] ace_ardomain,
    input logic                  ace_rvalid,
    input logic                  ace_rready,
    input logic [  ACE_ID_W-1:0] ace_rid,
    input logic                  ace_rack,
    input logic                  ace_awvalid,
    input logic                  ace_awready,
    input logic [  ACE_ID_W-1:0] ace_awid,
    input logic [    ADDR_W-1:0] ace_awaddr,
    input logic [           3:0] ace_awcache,
    input logic [           2:0] ace_awsnoop,
    input logic [           1:0] ace_awdomain,
    input logic                  ace_wvalid,
    input logic                  ace_wready,
    input logic [ACE_DATA_W-1:0] ace_wdata,
    input logic [ACE_STRB_W-1:0] ace_wstrb,
    input logic                  ace_wlast,
    input logic                  ace_bvalid,
    input logic [  ACE_ID_W-1:0] ace_bid,
    input logic                  ace_bready,
    input logic                  ace_wack,

    input logic                         lb_ace_own_valid_q,
    input own_req_t                     lb_ace_own_q,
    input logic                         ace_lb_own_ready_s0,
    input logic                         lb_ace_wr_valid_s0,
    input logic                         ace_lb_wr_ready_s0,
    input logic                         ace_lb_fill_valid_q,
    input fill_t                        ace_lb_fill_q,
    input logic                         ace_lb_wr_resp_valid_q,
    input wr_resp_t                     ace_lb_wr_resp_q,
    input logic                         ace_lb_ram_rd_valid_s0,
    input ram_rd_t                      ace_lb_ram_rd_s0,
    input logic                         lb_ace_ram_rd_ready_s0,
    input logic                         lb_ace_ram_data_valid_s1,
    input logic        [ACE_DATA_W-1:0] lb_ace_ram_data_s1,
    input logic                         rdp_ace_ar_valid_q,
    input logic                         ace_rdp_ar_ready_s0,
    input logic                         ace_rdp_r_valid_q,
    input rd_beat_t                     ace_rdp_r_q,
    input ace_limits_t                  reg_ace_limits_q,

    input logic [LIMIT_W-1:0] acr_own_count_q,
    input logic [LIMIT_W-1:0] acr_read_count_q,
    input logic               acr_rack_room_s0,
    input logic [LIMIT_W-1:0] acw_write_count_q,
    input logic               acw_wbuf_room_s1,

    input logic       acr_err_valid_s0,
    input err_code_e  acr_err_code_s0,
    input logic       acw_err_valid_s0,
    input err_event_t ace_reg_err_q,
    input err_count_t ace_reg_err_count_q
);

  localparam int unsigned PENDING_W = 8;
  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDER_DEPTH);

  function automatic logic [LIMIT_W-1:0] limit_of(input logic [LIMIT_W-1:0] value,
                                                  input logic [LIMIT_W-1:0] maximum);
    if (value == '0) return LIMIT_W'(1);
    if (value > maximum) return maximum;
    return value;
  endfunction

  logic ar_fire;
  logic aw_fire;
  logic w_fire;

  assign ar_fire = ace_arvalid && ace_arready;
  assign aw_fire = ace_awvalid && ace_awready;
  assign w_fire  = ace_wvalid && ace_wready;

  // CHECKER STATE
  logic                 live_q;
  logic [NUM_LINES-1:0] line_read_q;
  logic [NUM_LINES-1:0] line_write_q;
  logic [PENDING_W-1:0] rack_owed_q;
  logic [PENDING_W-1:0] wack_owed_q;
  logic [          1:0] w_beat_q;
  logic                 r_done;

  assign r_done = (ace_lb_fill_valid_q && ace_lb_fill_q.last) ||
      (ace_rdp_r_valid_q && ace_rdp_r_q.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= 1'b0;
      line_read_q  <= '0;
      line_write_q <= '0;
      rack_owed_q  <= '0;
      wack_owed_q  <= '0;
      w_beat_q     <= '0;
    end else begin
      live_q <= 1'b1;
      if (ace_lb_fill_valid_q && ace_lb_fill_q.last) line_read_q[ace_lb_fill_q.line] <= 1'b0;
      if (ar_fire && !ace_arid[ACE_ID_W-1]) line_read_q[ace_arid[LINE_IDX_W-1:0]] <= 1'b1;
      if (ace_lb_wr_resp_valid_q) line_write_q <= line_write_q & ~ace_lb_wr_resp_q.line_onehot;
      if (aw_fire) line_write_q[ace_awid[LINE_IDX_W-1:0]] <= 1'b1;
      rack_owed_q <= rack_owed_q + PENDING_W'(r_done) - PENDING_W'(ace_rack);
      wack_owed_q <= wack_owed_q + PENDING_W'(ace_bvalid && ace_bready) - PENDING_W'(ace_wack);
      if (w_fire) w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // HANDSHAKES HELD
  ar_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_arvalid && !ace_arready) |=> (ace_arvalid && $stable(
      {ace_arid, ace_araddr, ace_arlen, ace_arsize, ace_arburst,
       ace_arcache, ace_arsnoop, ace_ardomain}
  )));

  aw_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_awvalid && !ace_awready) |=> (ace_awvalid && $stable(
      {ace_awid, ace_awaddr, ace_awcache, ace_awsnoop, ace_awdomain}
  )));

  w_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_wvalid && !ace_wready) |=> (ace_wvalid && $stable(
      {ace_wdata, ace_wstrb, ace_wlast}
  )));

  // RESPONSE CHANNELS NEVER STALL
  ready_high_a :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> (ace_rready && ace_bready));

  // OUTSTANDING LIMITS
  own_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) acr_own_count_q <= LIMIT_W'(OWN_LIMIT_MAX));

  read_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      acr_read_count_q <= LIMIT_W'(READ_LIMIT_MAX));

  write_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      acw_write_count_q <= LIMIT_W'(WRITE_LIMIT_MAX));

  own_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_own_valid_q && ace_lb_own_ready_s0) |->
      (acr_own_count_q < limit_of(
      reg_ace_limits_q.own_limit, LIMIT_W'(OWN_LIMIT_MAX)
  )));

  read_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rdp_ace_ar_valid_q && ace_rdp_ar_ready_s0) |->
      (acr_read_count_q < limit_of(
      reg_ace_limits_q.read_limit, LIMIT_W'(READ_LIMIT_MAX)
  )));

  write_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0) |->
      (acw_write_count_q < limit_of(
      reg_ace_limits_q.write_limit, LIMIT_W'(WRITE_LIMIT_MAX)
  )));

  one_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ace_lb_own_ready_s0 && ace_rdp_ar_ready_s0));

  // ONE CLASS-0 TRANSACTION PER LINE
  ar_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_fire && !ace_arid[ACE_ID_W-1]) |->
      !(line_read_q[ace_arid[LINE_IDX_W-1:0]] || line_write_q[ace_arid[LINE_IDX_W-1:0]]));

  aw_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> (!ace_awid[ACE_ID_W-1] &&
      !(line_read_q[ace_awid[LINE_IDX_W-1:0]] || line_write_q[ace_awid[LINE_IDX_W-1:0]])));

  // ACKNOWLEDGES
  rack_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n) ace_rack |-> (rack_owed_q != '0));

  wack_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n) ace_wack |-> (wack_owed_q != '0));

  // W ORDER
  // The line of every AW with data is queued from its first AWVALID cycle,
  // and every word read for W is queued with its data. A W beat must carry
  // the next queued word, and that word must belong to the oldest queued AW.
  typedef struct packed {
    logic [LINE_IDX_W-1:0] line;
    logic [WORD_IDX_W-1:0] word;
    logic [ACE_DATA_W-1:0] data;
  } w_word_t;

  logic                                      aw_wait_q;
  logic                                      aw_data_start;
  logic    [ORDER_DEPTH-1:0][LINE_IDX_W-1:0] aw_line_q;
  logic    [  ORDER_PTR_W:0]                 aw_head_q;
  logic    [  ORDER_PTR_W:0]                 aw_tail_q;
  logic    [  ORDER_PTR_W:0]                 aw_owed;
  ram_rd_t                                   ram_read_q;
  w_word_t [ORDER_DEPTH-1:0]                 word_q;
  logic    [  ORDER_PTR_W:0]                 word_head_q;
  logic    [  ORDER_PTR_W:0]                 word_tail_q;
  logic    [  ORDER_PTR_W:0]                 word_count;
  w_word_t                                   word_head;

  assign aw_data_start = ace_awvalid && !aw_wait_q && (ace_awsnoop != AWSNOOP_EVICT);
  assign aw_owed       = aw_tail_q - aw_head_q;
  assign word_count    = word_tail_q - word_head_q;
  assign word_head     = word_q[word_head_q[ORDER_PTR_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q   <= 1'b0;
      aw_head_q   <= '0;
      aw_tail_q   <= '0;
      ram_read_q  <= '0;
      word_head_q <= '0;
      word_tail_q <= '0;
    end else begin
      aw_wait_q <= ace_awvalid && !ace_awready;
      if (aw_data_start) begin
        aw_line_q[aw_tail_q[ORDER_PTR_W-1:0]] <= ace_awid[LINE_IDX_W-1:0];
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_fire && ace_wlast) aw_head_q <= aw_head_q + 1'b1;
      if (ace_lb_ram_rd_valid_s0 && lb_ace_ram_rd_ready_s0) ram_read_q <= ace_lb_ram_rd_s0;
      if (lb_ace_ram_data_valid_s1) begin
        word_q[word_tail_q[ORDER_PTR_W-1:0]] <= {
          ram_read_q.line, ram_read_q.word, lb_ace_ram_data_s1
        };
        word_tail_q <= word_tail_q + 1'b1;
      end
      if (w_fire) word_head_q <= word_head_q + 1'b1;
    end
  end

  // A beat is offered only while an issued AW with data still owes its
  // burst, so completed W bursts never outnumber issued AWs with data.
  w_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) ace_wvalid |-> (aw_owed != '0));

  w_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> ((word_count != '0) && (word_head.line == aw_line_q[aw_head_q[ORDER_PTR_W-1:0]]) &&
      (word_head.word == w_beat_q) && (ace_wdata == word_head.data)));

  order_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_owed <= (ORDER_PTR_W + 1)'(ORDER_DEPTH)) &&
      (word_count <= (ORDER_PTR_W + 1)'(ORDER_DEPTH)));

  wlast_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> (ace_wlast == (w_beat_q == 2'd3)));

  // BUFFERS
  ram_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) lb_ace_ram_data_valid_s1 == $past(
      ace_lb_ram_rd_valid_s0 && lb_ace_ram_rd_ready_s0
  ));

  wbuf_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_ace_ram_data_valid_s1 |-> acw_wbuf_room_s1);

  rack_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_rvalid && ace_rready) |-> acr_rack_room_s0);

  // UNKNOWN CLASS-0 R IDS
  // An ownership transaction is open from the engine taking its request until
  // its last beat, four for ReadUnique and one for MakeUnique. A class-0 ID
  // with a bit set above the line index names no line at reduced sizes.
  logic [ NUM_LINES-1:0]      own_open_q;
  logic [ NUM_LINES-1:0][2:0] own_beats_left_q;
  logic                       own_take_s0;
  logic                       r_own_fire_s0;
  logic [LINE_IDX_W-1:0]      r_own_line_s0;
  logic                       r_own_known_s0;

  assign own_take_s0 = lb_ace_own_valid_q && ace_lb_own_ready_s0;
  assign r_own_fire_s0 = ace_rvalid && ace_rready && !ace_rid[ACE_ID_W-1];
  assign r_own_line_s0 = ace_rid[LINE_IDX_W-1:0];
  assign r_own_known_s0 = (ACE_IDX_W'(r_own_line_s0) == ace_rid[ACE_IDX_W-1:0])
      && own_open_q[r_own_line_s0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_open_q       <= '0;
      own_beats_left_q <= '0;
    end else begin
      if (r_own_fire_s0 && r_own_known_s0) begin
        own_beats_left_q[r_own_line_s0] <= own_beats_left_q[r_own_line_s0] - 3'd1;
        if (own_beats_left_q[r_own_line_s0] == 3'd1) own_open_q[r_own_line_s0] <= 1'b0;
      end
      if (own_take_s0) begin
        own_open_q[lb_ace_own_q.line] <= 1'b1;
        own_beats_left_q[lb_ace_own_q.line] <= (lb_ace_own_q.op == OWN_MAKE_UNIQUE) ? 3'd1 :
            3'(WORDS_PER_LINE);
      end
    end
  end

  unknown_id_logged_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_own_fire_s0 && !r_own_known_s0) |->
      (acr_err_valid_s0 && (acr_err_code_s0 == ERR_UNKNOWN_ID)));

  unknown_id_no_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_own_fire_s0 && !r_own_known_s0) |=> !ace_lb_fill_valid_q);


  // UNKNOWN CLASS-0 B IDS
  // A write transaction is open from its AW handshake until its B.
  logic b_fire_s0;
  logic b_known_s0;

  assign b_fire_s0 = ace_bvalid && ace_bready;
  assign b_known_s0 = !ace_bid[ACE_ID_W-1] &&
      (ACE_IDX_W'(ace_bid[LINE_IDX_W-1:0]) == ace_bid[ACE_IDX_W-1:0]) &&
      line_write_q[ace_bid[LINE_IDX_W-1:0]];

  unknown_b_id_logged_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (b_fire_s0 && !b_known_s0) |-> acw_err_valid_s0);

  unknown_b_id_no_response_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (b_fire_s0 && !b_known_s0) |=> !ace_lb_wr_resp_valid_q);

  // ERROR EVENTS
  err_count_t err_events_s0;

  assign err_events_s0 = ERR_INC_W'(acr_err_valid_s0) + ERR_INC_W'(acw_err_valid_s0);

  err_record_with_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_reg_err_q.valid == (ace_reg_err_count_q != '0));

  err_count_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) ace_reg_err_count_q == $past(err_events_s0));

  err_record_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) ace_reg_err_count_q > 1);

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on SYNCASYNCNET

bind hb_ace_master hb_ace_master_checker u_hb_ace_master_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ace_arvalid             (ace_arvalid),
    .ace_arready             (ace_arready),
    .ace_arid                (ace_arid),
    .ace_araddr              (ace_araddr),
    .ace_arlen               (ace_arlen),
    .ace_arsize              (ace_arsize),
    .ace_arburst             (ace_arburst),
    .ace_arcache             (ace_arcache),
    .ace_arsnoop             (ace_arsnoop),
    .ace_ardomain            (ace_ardomain),
    .ace_rvalid              (ace_rvalid),
    .ace_rready              (ace_rready),
    .ace_rid                 (ace_rid),
    .ace_rack                (ace_rack),
    .ace_awvalid             (ace_awvalid),
    .ace_awready             (ace_awready),
    .ace_awid                (ace_awid),
    .ace_awaddr              (ace_awaddr),
    .ace_awcache             (ace_awcache),
    .ace_awsnoop             (ace_awsnoop),
    .ace_awdomain            (ace_awdomain),
    .ace_wvalid              (ace_wvalid),
    .ace_wready              (ace_wready),
    .ace_wdata               (ace_wdata),
    .ace_wstrb               (ace_wstrb),
    .ace_wlast               (ace_wlast),
    .ace_bvalid              (ace_bvalid),
    .ace_bid                 (ace_bid),
    .ace_bready              (ace_bready),
    .ace_wack                (ace_wack),
    .lb_ace_own_valid_q      (lb_ace_own_valid_q),
    .lb_ace_own_q            (lb_ace_own_q),
    .ace_lb_own_ready_s0     (ace_lb_own_ready_s0),
    .lb_ace_wr_valid_s0      (lb_ace_wr_valid_s0),
    .ace_lb_wr_ready_s0      (ace_lb_wr_ready_s0),
    .ace_lb_fill_valid_q     (ace_lb_fill_valid_q),
    .ace_lb_fill_q           (ace_lb_fill_q),
    .ace_lb_wr_resp_valid_q  (ace_lb_wr_resp_valid_q),
    .ace_lb_wr_resp_q        (ace_lb_wr_resp_q),
    .ace_lb_ram_rd_valid_s0  (ace_lb_ram_rd_valid_s0),
    .ace_lb_ram_rd_s0        (ace_lb_ram_rd_s0),
    .lb_ace_ram_rd_ready_s0  (lb_ace_ram_rd_ready_s0),
    .lb_ace_ram_data_valid_s1(lb_ace_ram_data_valid_s1),
    .lb_ace_ram_data_s1      (lb_ace_ram_data_s1),
    .rdp_ace_ar_valid_q      (rdp_ace_ar_valid_q),
    .ace_rdp_ar_ready_s0     (ace_rdp_ar_ready_s0),
    .ace_rdp_r_valid_q       (ace_rdp_r_valid_q),
    .ace_rdp_r_q             (ace_rdp_r_q),
    .reg_ace_limits_q        (reg_ace_limits_q),
    .acr_own_count_q         (acr_own_count_q),
    .acr_read_count_q        (acr_read_count_q),
    .acr_rack_room_s0        (acr_rack_room_s0),
    .acw_write_count_q       (acw_write_count_q),
    .acw_wbuf_room_s1        (acw_wbuf_room_s1),
    .acr_err_valid_s0        (acr_ace_err_s0.valid),
    .acr_err_code_s0         (acr_ace_err_s0.code),
    .acw_err_valid_s0        (acw_ace_err_s0.valid),
    .ace_reg_err_q           (ace_reg_err_q),
    .ace_reg_err_count_q     (ace_reg_err_count_q)
);
