// Read address acceptance and decode of one port.
module hb_ingress_ar
  import hb_pkg::*;
  import hb_ingress_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // DEVICE AR
    input  logic                dev_arvalid,
    output logic                dev_arready,
    input  logic [AXI_ID_W-1:0] dev_arid,
    input  logic [  ADDR_W-1:0] dev_araddr,
    input  logic [         7:0] dev_arlen,
    input  logic [         2:0] dev_arsize,
    input  logic [         1:0] dev_arburst,

    // CONFIGURATION
    input window_table_t reg_all_windows_q,
    input logic          reg_all_port_enable_q,
    input logic          reg_ing_quiesce_q,

    // READ PATH
    output logic    ing_rdp_req_valid_q,
    output rd_req_t ing_rdp_req_q,
    input  logic    rdp_ing_req_ready_s0,

    // STATUS
    output logic       ar_port_busy_s0,
    output err_event_t ar_port_err_s0
);

  ax_req_t dec_req_q;
  ax_req_t dev_req_s0;
  // verilator lint_off UNUSEDSIGNAL
  ax_dec_t dec_s0;  // the read path cuts its own pieces and needs no window or strict bit
  // verilator lint_on UNUSEDSIGNAL
  logic    dec_full_q;
  logic    dec_full_d;
  logic    dec_leave_s0;
  logic    ar_ready_q;
  logic    ar_ready_en_s0;
  logic    ar_accept_s0;
  rd_req_t rd_req_s0;

  // ACCEPT
  assign dev_arready  = ar_ready_q && !reg_ing_quiesce_q;
  assign ar_accept_s0 = dev_arvalid && dev_arready;
  assign dec_leave_s0 = dec_full_q && (!ing_rdp_req_valid_q || rdp_ing_req_ready_s0);
  assign dec_full_d   = (dec_full_q && !dec_leave_s0) || ar_accept_s0;

  always_comb begin
    dev_req_s0.id    = dev_arid;
    dev_req_s0.addr  = dev_araddr;
    dev_req_s0.len   = dev_arlen;
    dev_req_s0.size  = dev_arsize;
    dev_req_s0.burst = axi_burst_e'(dev_arburst);
  end

  // The ready flop drops on an accept and, while low, follows the decode register, which
  // also opens it in the first cycle after reset.
  assign ar_ready_en_s0 = ar_accept_s0 || !ar_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_full_q <= 1'b0;
      dec_req_q  <= '0;
      ar_ready_q <= 1'b0;
    end else begin
      dec_full_q <= dec_full_d;
      if (ar_ready_en_s0) ar_ready_q <= !dec_full_d;
      if (ar_accept_s0) dec_req_q <= dev_req_s0;
    end
  end

  // DECODE
  hb_ingress_decode #(
      .PORT(PORT)
  ) u_decode (
      .req_s0       (dec_req_q),
      .windows_q    (reg_all_windows_q),
      .port_enable_q(reg_all_port_enable_q),
      .dec_s0       (dec_s0)
  );

  always_comb begin
    rd_req_s0.id       = dec_req_q.id;
    rd_req_s0.addr     = dec_s0.start_addr;
    rd_req_s0.len      = dec_req_q.len;
    rd_req_s0.size     = dec_req_q.size;
    rd_req_s0.burst    = dec_req_q.burst;
    rd_req_s0.coherent = dec_s0.coherent;
    rd_req_s0.err      = dec_s0.resp;
  end

  // REQUEST REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_rdp_req_valid_q <= 1'b0;
      ing_rdp_req_q       <= '0;
    end else begin
      if (dec_leave_s0) begin
        ing_rdp_req_valid_q <= 1'b1;
        ing_rdp_req_q       <= rd_req_s0;
      end else if (rdp_ing_req_ready_s0) begin
        ing_rdp_req_valid_q <= 1'b0;
      end
    end
  end

  // ERROR EVENT
  always_comb begin
    ar_port_err_s0       = '0;
    ar_port_err_s0.valid = dec_leave_s0 && (dec_s0.resp != RESP_OKAY);
    ar_port_err_s0.code  = dec_s0.code;
    ar_port_err_s0.port  = PORT_IDX_W'(PORT);
    ar_port_err_s0.id    = dec_req_q.id;
    ar_port_err_s0.addr  = dec_req_q.addr;
  end

  assign ar_port_busy_s0 = dec_full_q || ing_rdp_req_valid_q;

endmodule
