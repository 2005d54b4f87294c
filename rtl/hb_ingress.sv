// Device ingress: the two AXI4 write and read ports of the bridge.

module hb_ingress
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DEVICE PORTS
    input  logic [NUM_PORTS-1:0]                 dev_awvalid,
    output logic [NUM_PORTS-1:0]                 dev_awready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] dev_awid,
    input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] dev_awaddr,
    input  logic [NUM_PORTS-1:0][           7:0] dev_awlen,
    input  logic [NUM_PORTS-1:0][           2:0] dev_awsize,
    input  logic [NUM_PORTS-1:0][           1:0] dev_awburst,
    // Lock, cache and protection are accepted and ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [NUM_PORTS-1:0]                 dev_awlock,
    input  logic [NUM_PORTS-1:0][           3:0] dev_awcache,
    input  logic [NUM_PORTS-1:0][           2:0] dev_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [NUM_PORTS-1:0]                 dev_wvalid,
    output logic [NUM_PORTS-1:0]                 dev_wready,
    input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] dev_wdata,
    input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] dev_wstrb,
    input  logic [NUM_PORTS-1:0]                 dev_wlast,
    output logic [NUM_PORTS-1:0]                 dev_bvalid,
    input  logic [NUM_PORTS-1:0]                 dev_bready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] dev_bid,
    output logic [NUM_PORTS-1:0][           1:0] dev_bresp,
    input  logic [NUM_PORTS-1:0]                 dev_arvalid,
    output logic [NUM_PORTS-1:0]                 dev_arready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] dev_arid,
    input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] dev_araddr,
    input  logic [NUM_PORTS-1:0][           7:0] dev_arlen,
    input  logic [NUM_PORTS-1:0][           2:0] dev_arsize,
    input  logic [NUM_PORTS-1:0][           1:0] dev_arburst,
    // Lock, cache and protection of reads are ignored as well.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [NUM_PORTS-1:0]                 dev_arlock,
    input  logic [NUM_PORTS-1:0][           3:0] dev_arcache,
    input  logic [NUM_PORTS-1:0][           2:0] dev_arprot,
    // verilator lint_on UNUSEDSIGNAL

    // CONFIGURATION
    input window_table_t                 reg_all_windows_q,
    input logic          [NUM_PORTS-1:0] reg_all_port_enable_q,
    input logic          [NUM_PORTS-1:0] reg_ing_quiesce_q,

    // PIECES AND PLACEMENT
    output logic   [NUM_PORTS-1:0] ing_lb_piece_valid_q,
    output piece_t [NUM_PORTS-1:0] ing_lb_piece_q,
    input  logic   [NUM_PORTS-1:0] lb_ing_piece_ready_s0,
    input  place_t                 lb_ing_place_s0,

    // DEVICE DATA WORDS
    output logic      [NUM_PORTS-1:0] ing_lb_word_valid_q,
    output dev_word_t [NUM_PORTS-1:0] ing_lb_word_q,
    input  logic      [NUM_PORTS-1:0] lb_ing_word_ready_s0,

    // PIECE RETIRES
    input logic          [NUM_PORTS-1:0] trk_ing_retire_valid_s0,
    input piece_retire_t [NUM_PORTS-1:0] trk_ing_retire_s0,

    // READ REQUESTS
    output logic    [NUM_PORTS-1:0] ing_rdp_req_valid_q,
    output rd_req_t [NUM_PORTS-1:0] ing_rdp_req_q,
    input  logic    [NUM_PORTS-1:0] rdp_ing_req_ready_s0,

    // STATUS
    output logic       [NUM_PORTS-1:0] ing_reg_port_idle_s0,
    output err_event_t [NUM_PORTS-1:0] ing_reg_err_q,
    output err_count_t [NUM_PORTS-1:0] ing_reg_err_count_q
);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    hb_ingress_port #(
        .PORT(p)
    ) u_port (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .dev_awvalid            (dev_awvalid[p]),
        .dev_awready            (dev_awready[p]),
        .dev_awid               (dev_awid[p]),
        .dev_awaddr             (dev_awaddr[p]),
        .dev_awlen              (dev_awlen[p]),
        .dev_awsize             (dev_awsize[p]),
        .dev_awburst            (dev_awburst[p]),
        .dev_wvalid             (dev_wvalid[p]),
        .dev_wready             (dev_wready[p]),
        .dev_wdata              (dev_wdata[p]),
        .dev_wstrb              (dev_wstrb[p]),
        .dev_wlast              (dev_wlast[p]),
        .dev_bvalid             (dev_bvalid[p]),
        .dev_bready             (dev_bready[p]),
        .dev_bid                (dev_bid[p]),
        .dev_bresp              (dev_bresp[p]),
        .dev_arvalid            (dev_arvalid[p]),
        .dev_arready            (dev_arready[p]),
        .dev_arid               (dev_arid[p]),
        .dev_araddr             (dev_araddr[p]),
        .dev_arlen              (dev_arlen[p]),
        .dev_arsize             (dev_arsize[p]),
        .dev_arburst            (dev_arburst[p]),
        .reg_all_windows_q      (reg_all_windows_q),
        .reg_all_port_enable_q  (reg_all_port_enable_q[p]),
        .reg_ing_quiesce_q      (reg_ing_quiesce_q[p]),
        .ing_lb_piece_valid_q   (ing_lb_piece_valid_q[p]),
        .ing_lb_piece_q         (ing_lb_piece_q[p]),
        .lb_ing_piece_ready_s0  (lb_ing_piece_ready_s0[p]),
        .lb_ing_place_s0        (lb_ing_place_s0),
        .ing_lb_word_valid_q    (ing_lb_word_valid_q[p]),
        .ing_lb_word_q          (ing_lb_word_q[p]),
        .lb_ing_word_ready_s0   (lb_ing_word_ready_s0[p]),
        .trk_ing_retire_valid_s0(trk_ing_retire_valid_s0[p]),
        .trk_ing_retire_s0      (trk_ing_retire_s0[p]),
        .ing_rdp_req_valid_q    (ing_rdp_req_valid_q[p]),
        .ing_rdp_req_q          (ing_rdp_req_q[p]),
        .rdp_ing_req_ready_s0   (rdp_ing_req_ready_s0[p]),
        .ing_reg_port_idle_s0   (ing_reg_port_idle_s0[p]),
        .ing_reg_err_q          (ing_reg_err_q[p]),
        .ing_reg_err_count_q    (ing_reg_err_count_q[p])
    );
  end

endmodule
