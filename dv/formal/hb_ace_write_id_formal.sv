// Formal harness of unknown B IDs at the ACE engine with fewer lines than the ID index holds.
module hb_ace_write_id_formal
  import hb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ace_awready,
    input logic                     ace_wready,
    input logic                     ace_bvalid,
    input logic    [  ACE_ID_W-1:0] ace_bid,
    input logic    [           1:0] ace_bresp,
    input logic                     lb_ace_wr_valid_s0,
    input wr_req_t                  lb_ace_wr_q,
    input logic                     lb_ace_ram_rd_ready_s0,
    input logic                     lb_ace_ram_data_valid_s1,
    input logic    [ACE_DATA_W-1:0] lb_ace_ram_data_s1,
    input logic                     rdp_acw_wr_hold_s0,
    input logic    [   LIMIT_W-1:0] reg_acw_write_limit_q,
    input logic    [ NUM_LINES-1:0] acr_acw_line_busy_q
);

  // DUT OUTPUTS
  logic                        ace_awvalid;
  logic       [  ACE_ID_W-1:0] ace_awid;
  logic       [    ADDR_W-1:0] ace_awaddr;
  logic       [           7:0] ace_awlen;
  logic       [           2:0] ace_awsize;
  logic       [           1:0] ace_awburst;
  logic                        ace_awlock;
  logic       [           3:0] ace_awcache;
  logic       [           2:0] ace_awprot;
  logic       [           2:0] ace_awsnoop;
  logic       [           1:0] ace_awdomain;
  logic       [           1:0] ace_awbar;
  logic                        ace_wvalid;
  logic       [ACE_DATA_W-1:0] ace_wdata;
  logic       [ACE_STRB_W-1:0] ace_wstrb;
  logic                        ace_wlast;
  logic                        ace_bready;
  logic                        ace_wack;
  logic                        ace_lb_wr_ready_s0;
  logic                        ace_lb_wr_resp_valid_q;
  wr_resp_t                    ace_lb_wr_resp_q;
  logic                        ace_lb_ram_rd_valid_s0;
  ram_rd_t                     ace_lb_ram_rd_s0;
  logic       [ NUM_LINES-1:0] acw_acr_line_busy_q;
  logic       [   LIMIT_W-1:0] acw_write_count_q;
  logic                        acw_wbuf_room_s1;
  err_event_t                  acw_ace_err_s0;

  // HARNESS STATE
  logic                        init_q = 1'b1;
  logic       [ NUM_LINES-1:0] open_q;  // AW handshake seen, B not yet
  logic                        aw_fire_s0;
  logic                        b_fire_s0;
  logic                        b_class0_s0;
  logic                        b_fits_s0;
  logic       [LINE_IDX_W-1:0] b_line_s0;
  logic                        b_unknown_fire_s0;
  logic                        b_unknown_fire_q;
  logic                        unlogged_bad_s0;
  logic                        unlogged_bad_q;
  logic                        response_bad_q;

  hb_ace_write u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ace_awvalid             (ace_awvalid),
      .ace_awready             (ace_awready),
      .ace_awid                (ace_awid),
      .ace_awaddr              (ace_awaddr),
      .ace_awlen               (ace_awlen),
      .ace_awsize              (ace_awsize),
      .ace_awburst             (ace_awburst),
      .ace_awlock              (ace_awlock),
      .ace_awcache             (ace_awcache),
      .ace_awprot              (ace_awprot),
      .ace_awsnoop             (ace_awsnoop),
      .ace_awdomain            (ace_awdomain),
      .ace_awbar               (ace_awbar),
      .ace_wvalid              (ace_wvalid),
      .ace_wready              (ace_wready),
      .ace_wdata               (ace_wdata),
      .ace_wstrb               (ace_wstrb),
      .ace_wlast               (ace_wlast),
      .ace_bvalid              (ace_bvalid),
      .ace_bready              (ace_bready),
      .ace_bid                 (ace_bid),
      .ace_bresp               (ace_bresp),
      .ace_wack                (ace_wack),
      .lb_ace_wr_valid_s0      (lb_ace_wr_valid_s0),
      .lb_ace_wr_q             (lb_ace_wr_q),
      .ace_lb_wr_ready_s0      (ace_lb_wr_ready_s0),
      .ace_lb_wr_resp_valid_q  (ace_lb_wr_resp_valid_q),
      .ace_lb_wr_resp_q        (ace_lb_wr_resp_q),
      .ace_lb_ram_rd_valid_s0  (ace_lb_ram_rd_valid_s0),
      .ace_lb_ram_rd_s0        (ace_lb_ram_rd_s0),
      .lb_ace_ram_rd_ready_s0  (lb_ace_ram_rd_ready_s0),
      .lb_ace_ram_data_valid_s1(lb_ace_ram_data_valid_s1),
      .lb_ace_ram_data_s1      (lb_ace_ram_data_s1),
      .rdp_acw_wr_hold_s0      (rdp_acw_wr_hold_s0),
      .reg_acw_write_limit_q   (reg_acw_write_limit_q),
      .acr_acw_line_busy_q     (acr_acw_line_busy_q),
      .acw_acr_line_busy_q     (acw_acr_line_busy_q),
      .acw_write_count_q       (acw_write_count_q),
      .acw_wbuf_room_s1        (acw_wbuf_room_s1),
      .acw_ace_err_s0          (acw_ace_err_s0)
  );

  // OPEN WRITES
  // A write is open from its AW handshake until a B with its ID.
  assign aw_fire_s0 = ace_awvalid && ace_awready;
  assign b_fire_s0 = ace_bvalid && ace_bready;
  assign b_class0_s0 = !ace_bid[ACE_ID_W-1];
  assign b_fits_s0 = (ace_bid[ACE_IDX_W-1:0] == ACE_IDX_W'(ace_bid[LINE_IDX_W-1:0]));
  assign b_line_s0 = ace_bid[LINE_IDX_W-1:0];
  assign b_unknown_fire_s0 = b_fire_s0 && b_class0_s0 && !(b_fits_s0 && open_q[b_line_s0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (b_fire_s0 && b_class0_s0 && b_fits_s0) open_q[b_line_s0] <= 1'b0;
      if (aw_fire_s0) open_q[ace_awid[LINE_IDX_W-1:0]] <= 1'b1;
    end
  end

  // INPUT CONSTRAINTS
  // Every other input is free, so B beats of any ID arrive in any cycle.
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // no B before its AW handshake
  // The interconnect answers an AW only after its handshake, so a B never
  // carries the ID of the AW still offered on the channel.
  always_comb begin
    if (!init_q) assume (!(ace_bvalid && ace_awvalid && (ace_bid == ace_awid)));
  end

  // PROPERTY CHECKS
  assign unlogged_bad_s0 = b_unknown_fire_s0
      && !(acw_ace_err_s0.valid && (acw_ace_err_s0.code == ERR_UNKNOWN_ID));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_unknown_fire_q <= 1'b0;
      unlogged_bad_q   <= 1'b0;
      response_bad_q   <= 1'b0;
    end else begin
      b_unknown_fire_q <= b_unknown_fire_s0;
      unlogged_bad_q   <= unlogged_bad_s0;
      response_bad_q   <= b_unknown_fire_q && ace_lb_wr_resp_valid_q;
    end
  end

  // PROPERTIES
  unknown_b_id_logged_ap :
  assert property (@(posedge clk) !unlogged_bad_q);

  unknown_b_id_no_response_ap :
  assert property (@(posedge clk) !response_bad_q);

endmodule
