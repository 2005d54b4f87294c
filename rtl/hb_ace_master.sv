// ACE subset master: ownership requests, reads, writebacks and their responses.
module hb_ace_master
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
    input  logic [           1:0] ace_bresp,
    output logic                  ace_wack,

    // LINE BUFFER
    input  logic                      lb_ace_own_valid_q,
    input  own_req_t                  lb_ace_own_q,
    output logic                      ace_lb_own_ready_s0,
    input  logic                      lb_ace_wr_valid_s0,
    input  wr_req_t                   lb_ace_wr_q,
    output logic                      ace_lb_wr_ready_s0,
    output logic                      ace_lb_fill_valid_q,
    output fill_t                     ace_lb_fill_q,
    output logic                      ace_lb_wr_resp_valid_q,
    output wr_resp_t                  ace_lb_wr_resp_q,
    input  logic     [ NUM_LINES-1:0] lb_ace_rack_ok_s0,
    output logic                      ace_lb_ram_rd_valid_s0,
    output ram_rd_t                   ace_lb_ram_rd_s0,
    input  logic                      lb_ace_ram_rd_ready_s0,
    input  logic                      lb_ace_ram_data_valid_s1,
    input  logic     [ACE_DATA_W-1:0] lb_ace_ram_data_s1,

    // READ PATH
    input  logic     rdp_ace_ar_valid_q,
    input  rd_ar_t   rdp_ace_ar_q,
    output logic     ace_rdp_ar_ready_s0,
    output logic     ace_rdp_r_valid_q,
    output rd_beat_t ace_rdp_r_q,
    input  logic     rdp_ace_own_hold_s0,  // a read of the line is open
    input  logic     rdp_ace_wr_hold_s0,

    // REGISTERS
    input  ace_limits_t reg_ace_limits_q,
    input  logic        reg_all_drain_q,
    output err_event_t  ace_reg_err_q,
    output err_count_t  ace_reg_err_count_q  // events behind the record
);

  logic       [NUM_LINES-1:0] acr_acw_line_busy_q;
  logic       [NUM_LINES-1:0] acw_acr_line_busy_q;
  // Counts and room flags read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic       [  LIMIT_W-1:0] acr_own_count_q;
  logic       [  LIMIT_W-1:0] acr_read_count_q;
  logic                       acr_rack_room_s0;
  logic       [  LIMIT_W-1:0] acw_write_count_q;
  logic                       acw_wbuf_room_s1;
  // verilator lint_on UNUSEDSIGNAL
  err_event_t                 acr_ace_err_s0;
  err_event_t                 acw_ace_err_s0;

  // READ SIDE
  hb_ace_read u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ace_arvalid         (ace_arvalid),
      .ace_arready         (ace_arready),
      .ace_arid            (ace_arid),
      .ace_araddr          (ace_araddr),
      .ace_arlen           (ace_arlen),
      .ace_arsize          (ace_arsize),
      .ace_arburst         (ace_arburst),
      .ace_arlock          (ace_arlock),
      .ace_arcache         (ace_arcache),
      .ace_arprot          (ace_arprot),
      .ace_arsnoop         (ace_arsnoop),
      .ace_ardomain        (ace_ardomain),
      .ace_arbar           (ace_arbar),
      .ace_rvalid          (ace_rvalid),
      .ace_rready          (ace_rready),
      .ace_rid             (ace_rid),
      .ace_rdata           (ace_rdata),
      .ace_rresp           (ace_rresp),
      .ace_rlast           (ace_rlast),
      .ace_rack            (ace_rack),
      .lb_ace_own_valid_q  (lb_ace_own_valid_q),
      .lb_ace_own_q        (lb_ace_own_q),
      .ace_lb_own_ready_s0 (ace_lb_own_ready_s0),
      .ace_lb_fill_valid_q (ace_lb_fill_valid_q),
      .ace_lb_fill_q       (ace_lb_fill_q),
      .lb_ace_rack_ok_s0   (lb_ace_rack_ok_s0),
      .rdp_ace_ar_valid_q  (rdp_ace_ar_valid_q),
      .rdp_ace_ar_q        (rdp_ace_ar_q),
      .ace_rdp_ar_ready_s0 (ace_rdp_ar_ready_s0),
      .ace_rdp_r_valid_q   (ace_rdp_r_valid_q),
      .ace_rdp_r_q         (ace_rdp_r_q),
      .rdp_acr_own_hold_s0 (rdp_ace_own_hold_s0),
      .reg_acr_drain_q     (reg_all_drain_q),
      .reg_acr_own_limit_q (reg_ace_limits_q.own_limit),
      .reg_acr_read_limit_q(reg_ace_limits_q.read_limit),
      .acw_acr_line_busy_q (acw_acr_line_busy_q),
      .acr_acw_line_busy_q (acr_acw_line_busy_q),
      .acr_own_count_q     (acr_own_count_q),
      .acr_read_count_q    (acr_read_count_q),
      .acr_rack_room_s0    (acr_rack_room_s0),
      .acr_ace_err_s0      (acr_ace_err_s0)
  );

  // WRITE SIDE
  hb_ace_write u_write (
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
      .rdp_acw_wr_hold_s0      (rdp_ace_wr_hold_s0),
      .reg_acw_write_limit_q   (reg_ace_limits_q.write_limit),
      .acr_acw_line_busy_q     (acr_acw_line_busy_q),
      .acw_acr_line_busy_q     (acw_acr_line_busy_q),
      .acw_write_count_q       (acw_write_count_q),
      .acw_wbuf_room_s1        (acw_wbuf_room_s1),
      .acw_ace_err_s0          (acw_ace_err_s0)
  );

  // ERROR MERGE
  logic err_en_s0;

  assign err_en_s0 = acr_ace_err_s0.valid || acw_ace_err_s0.valid || ace_reg_err_q.valid;

  // R and B errors can come in the same cycle. The count carries both, and
  // the record of the B error is kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ace_reg_err_q <= '0;
    end else if (err_en_s0) begin
      ace_reg_err_q <= acw_ace_err_s0.valid ? acw_ace_err_s0 : acr_ace_err_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ace_reg_err_count_q <= '0;
    end else if (err_en_s0) begin
      ace_reg_err_count_q <= ERR_INC_W'(acr_ace_err_s0.valid) + ERR_INC_W'(acw_ace_err_s0.valid);
    end
  end

endmodule
