// Top level of the bridge: two AXI4 device ports onto the ACE subset port.
module hb_iocb
  import hb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DEVICE PORTS, AXI4 SLAVE, INDEXED BY PORT
    input  logic [NUM_PORTS-1:0]                 dev_awvalid,
    output logic [NUM_PORTS-1:0]                 dev_awready,
    input  logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] dev_awid,
    input  logic [NUM_PORTS-1:0][    ADDR_W-1:0] dev_awaddr,
    input  logic [NUM_PORTS-1:0][           7:0] dev_awlen,
    input  logic [NUM_PORTS-1:0][           2:0] dev_awsize,
    input  logic [NUM_PORTS-1:0][           1:0] dev_awburst,
    input  logic [NUM_PORTS-1:0]                 dev_awlock,
    input  logic [NUM_PORTS-1:0][           3:0] dev_awcache,
    input  logic [NUM_PORTS-1:0][           2:0] dev_awprot,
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
    input  logic [NUM_PORTS-1:0]                 dev_arlock,
    input  logic [NUM_PORTS-1:0][           3:0] dev_arcache,
    input  logic [NUM_PORTS-1:0][           2:0] dev_arprot,
    output logic [NUM_PORTS-1:0]                 dev_rvalid,
    input  logic [NUM_PORTS-1:0]                 dev_rready,
    output logic [NUM_PORTS-1:0][  AXI_ID_W-1:0] dev_rid,
    output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] dev_rdata,
    output logic [NUM_PORTS-1:0][           1:0] dev_rresp,
    output logic [NUM_PORTS-1:0]                 dev_rlast,

    // ACE SUBSET MASTER PORT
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
    input  logic                  ace_acvalid,
    output logic                  ace_acready,
    input  logic [    ADDR_W-1:0] ace_acaddr,
    input  logic [           3:0] ace_acsnoop,
    input  logic [           2:0] ace_acprot,
    output logic                  ace_crvalid,
    input  logic                  ace_crready,
    output logic [           4:0] ace_crresp,
    output logic                  ace_cdvalid,
    input  logic                  ace_cdready,
    output logic [ACE_DATA_W-1:0] ace_cddata,
    output logic                  ace_cdlast,

    // APB4 REGISTER PORT
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    output logic irq
);

  // RESET
  logic rst_sync_n;

  hb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // CONFIGURATION AND STATUS
  window_table_t                                   reg_all_windows_q;
  logic           [  NUM_PORTS-1:0]                reg_all_port_enable_q;
  logic           [  NUM_PORTS-1:0]                reg_ing_quiesce_q;
  logic           [NUM_WINDOWS-1:0]                reg_lb_close_windows_q;
  logic                                            reg_all_drain_q;
  ace_limits_t                                     reg_ace_limits_q;
  evict_cfg_t                                      reg_lb_evict_cfg_q;
  logic           [  NUM_PORTS-1:0]                reg_trk_drop_clear_q;

  logic           [  NUM_PORTS-1:0]                ing_reg_port_idle_s0;
  logic           [  NUM_PORTS-1:0]                trk_reg_port_busy_s0;
  logic           [  NUM_PORTS-1:0]                trk_reg_drop_sticky_q;
  logic           [  NUM_PORTS-1:0]                rdp_reg_port_busy_s0;
  logic                                            lb_reg_window_busy_s0;

  err_event_t     [  NUM_PORTS-1:0]                ing_reg_err_q;
  err_event_t                                      trk_reg_err_q;
  err_event_t                                      lb_reg_err_q;
  err_event_t                                      ace_reg_err_q;
  err_event_t                                      snp_reg_err_q;

  err_count_t     [  NUM_PORTS-1:0]                ing_reg_err_count_q;
  err_count_t                                      lb_reg_err_count_q;
  err_count_t                                      ace_reg_err_count_q;

  // PIECES AND PLACEMENT
  logic           [  NUM_PORTS-1:0]                ing_lb_piece_valid_q;
  piece_t         [  NUM_PORTS-1:0]                ing_lb_piece_q;
  logic           [  NUM_PORTS-1:0]                lb_ing_piece_ready_s0;
  place_t                                          lb_ing_place_s0;
  logic                                            lb_trk_alloc_valid_s0;
  trk_alloc_t                                      lb_trk_alloc_s0;
  logic                                            trk_lb_free_valid_q;
  logic           [  TRK_IDX_W-1:0]                trk_lb_free_idx_q;

  // DEVICE DATA WORDS
  logic           [  NUM_PORTS-1:0]                ing_lb_word_valid_q;
  dev_word_t      [  NUM_PORTS-1:0]                ing_lb_word_q;
  logic           [  NUM_PORTS-1:0]                lb_ing_word_ready_s0;
  logic           [  NUM_PORTS-1:0]                ing_trk_word_fire_s0;

  // RETIRE
  logic           [  NUM_PORTS-1:0]                trk_lb_retire_valid_s0;
  retire_t        [  NUM_PORTS-1:0]                trk_lb_retire_s0;
  logic           [  NUM_PORTS-1:0][NUM_LINES-1:0] trk_lb_retire_lines_s0;
  logic           [  NUM_PORTS-1:0]                trk_ing_retire_valid_s0;
  piece_retire_t  [  NUM_PORTS-1:0]                trk_ing_retire_s0;

  // PER-LINE STATUS
  logic           [  NUM_LINES-1:0]                trk_lb_line_head_s0;
  logic           [  NUM_LINES-1:0]                trk_lb_line_ready_s0;
  logic           [  NUM_LINES-1:0]                trk_lb_line_data_done_s0;
  logic           [  NUM_LINES-1:0]                trk_lb_rack_hold_s0;
  logic           [  NUM_LINES-1:0]                lb_trk_commit_ok_q;
  logic           [  NUM_LINES-1:0]                lb_trk_line_err_q;
  logic           [  NUM_LINES-1:0]                lb_trk_owned_set_q;
  logic           [  NUM_LINES-1:0]                lb_ace_rack_ok_s0;

  // LINE-LEVEL ACE TRAFFIC
  logic                                            lb_ace_own_valid_q;
  own_req_t                                        lb_ace_own_q;
  logic                                            ace_lb_own_ready_s0;
  logic                                            lb_ace_wr_valid_s0;
  wr_req_t                                         lb_ace_wr_q;
  logic                                            ace_lb_wr_ready_s0;
  logic                                            ace_lb_fill_valid_q;
  fill_t                                           ace_lb_fill_q;
  logic                                            ace_lb_wr_resp_valid_q;
  wr_resp_t                                        ace_lb_wr_resp_q;
  logic                                            ace_lb_ram_rd_valid_s0;
  ram_rd_t                                         ace_lb_ram_rd_s0;
  logic                                            lb_ace_ram_rd_ready_s0;
  logic                                            lb_ace_ram_data_valid_s1;
  logic           [ ACE_DATA_W-1:0]                lb_ace_ram_data_s1;
  line_addr_vec_t                                  lb_snp_line_addr_q;
  logic           [  NUM_LINES-1:0]                lb_snp_line_owned_s0;
  logic           [  NUM_LINES-1:0]                lb_snp_line_wb_issued_s0;
  logic           [  NUM_LINES-1:0]                lb_snp_line_dirty_s0;
  logic                                            snp_lb_take_valid_s1;
  logic                                            snp_lb_freeze_s0;
  snp_take_t                                       snp_lb_take_s1;
  logic                                            snp_lb_unlock_s0;
  logic                                            snp_lb_ram_rd_valid_s0;
  ram_rd_t                                         snp_lb_ram_rd_s0;
  logic                                            lb_snp_ram_rd_ready_s0;
  logic                                            lb_snp_ram_data_valid_s1;
  logic           [ ACE_DATA_W-1:0]                lb_snp_ram_data_s1;

  // READ PATH
  logic           [  NUM_PORTS-1:0]                ing_rdp_req_valid_q;
  rd_req_t        [  NUM_PORTS-1:0]                ing_rdp_req_q;
  logic           [  NUM_PORTS-1:0]                rdp_ing_req_ready_s0;
  logic                                            rdp_ace_ar_valid_q;
  rd_ar_t                                          rdp_ace_ar_q;
  logic                                            ace_rdp_ar_ready_s0;
  logic                                            ace_rdp_r_valid_q;
  rd_beat_t                                        ace_rdp_r_q;
  logic                                            rdp_ace_own_hold_s0;
  logic                                            rdp_ace_wr_hold_s0;
  logic           [  NUM_LINES-1:0]                lb_rdp_line_held_s0;
  line_addr_vec_t                                  lb_rdp_line_addr_q;
  logic           [  NUM_LINES-1:0]                rdp_lb_line_close_s0;
  rd_line_t       [  NUM_PORTS-1:0]                rdp_lb_wait_q;
  err_event_t                                      rdp_reg_err_q;
  err_count_t                                      rdp_reg_err_count_q;

  // REGISTER UNIT
  hb_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_pready            (apb_pready),
      .apb_prdata            (apb_prdata),
      .apb_pslverr           (apb_pslverr),
      .irq                   (irq),
      .reg_all_windows_q     (reg_all_windows_q),
      .reg_all_port_enable_q (reg_all_port_enable_q),
      .reg_ing_quiesce_q     (reg_ing_quiesce_q),
      .reg_lb_close_windows_q(reg_lb_close_windows_q),
      .reg_all_drain_q       (reg_all_drain_q),
      .reg_ace_limits_q      (reg_ace_limits_q),
      .reg_lb_evict_cfg_q    (reg_lb_evict_cfg_q),
      .reg_trk_drop_clear_q  (reg_trk_drop_clear_q),
      .ing_reg_port_idle_s0  (ing_reg_port_idle_s0),
      .trk_reg_port_busy_s0  (trk_reg_port_busy_s0),
      .trk_reg_drop_sticky_q (trk_reg_drop_sticky_q),
      .rdp_reg_port_busy_s0  (rdp_reg_port_busy_s0),
      .lb_reg_window_busy_s0 (lb_reg_window_busy_s0),
      .ing_reg_err_q         (ing_reg_err_q),
      .ing_reg_err_count_q   (ing_reg_err_count_q),
      .trk_reg_err_q         (trk_reg_err_q),
      .lb_reg_err_q          (lb_reg_err_q),
      .lb_reg_err_count_q    (lb_reg_err_count_q),
      .ace_reg_err_q         (ace_reg_err_q),
      .ace_reg_err_count_q   (ace_reg_err_count_q),
      .snp_reg_err_q         (snp_reg_err_q),
      .rdp_reg_err_q         (rdp_reg_err_q),
      .rdp_reg_err_count_q   (rdp_reg_err_count_q)
  );

  // DEVICE INGRESS
  hb_ingress u_ingress (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .dev_awvalid            (dev_awvalid),
      .dev_awready            (dev_awready),
      .dev_awid               (dev_awid),
      .dev_awaddr             (dev_awaddr),
      .dev_awlen              (dev_awlen),
      .dev_awsize             (dev_awsize),
      .dev_awburst            (dev_awburst),
      .dev_awlock             (dev_awlock),
      .dev_awcache            (dev_awcache),
      .dev_awprot             (dev_awprot),
      .dev_wvalid             (dev_wvalid),
      .dev_wready             (dev_wready),
      .dev_wdata              (dev_wdata),
      .dev_wstrb              (dev_wstrb),
      .dev_wlast              (dev_wlast),
      .dev_bvalid             (dev_bvalid),
      .dev_bready             (dev_bready),
      .dev_bid                (dev_bid),
      .dev_bresp              (dev_bresp),
      .dev_arvalid            (dev_arvalid),
      .dev_arready            (dev_arready),
      .dev_arid               (dev_arid),
      .dev_araddr             (dev_araddr),
      .dev_arlen              (dev_arlen),
      .dev_arsize             (dev_arsize),
      .dev_arburst            (dev_arburst),
      .dev_arlock             (dev_arlock),
      .dev_arcache            (dev_arcache),
      .dev_arprot             (dev_arprot),
      .reg_all_windows_q      (reg_all_windows_q),
      .reg_all_port_enable_q  (reg_all_port_enable_q),
      .reg_ing_quiesce_q      (reg_ing_quiesce_q),
      .ing_lb_piece_valid_q   (ing_lb_piece_valid_q),
      .ing_lb_piece_q         (ing_lb_piece_q),
      .lb_ing_piece_ready_s0  (lb_ing_piece_ready_s0),
      .lb_ing_place_s0        (lb_ing_place_s0),
      .ing_lb_word_valid_q    (ing_lb_word_valid_q),
      .ing_lb_word_q          (ing_lb_word_q),
      .lb_ing_word_ready_s0   (lb_ing_word_ready_s0),
      .trk_ing_retire_valid_s0(trk_ing_retire_valid_s0),
      .trk_ing_retire_s0      (trk_ing_retire_s0),
      .ing_rdp_req_valid_q    (ing_rdp_req_valid_q),
      .ing_rdp_req_q          (ing_rdp_req_q),
      .rdp_ing_req_ready_s0   (rdp_ing_req_ready_s0),
      .ing_reg_port_idle_s0   (ing_reg_port_idle_s0),
      .ing_reg_err_q          (ing_reg_err_q),
      .ing_reg_err_count_q    (ing_reg_err_count_q)
  );

  assign ing_trk_word_fire_s0 = ing_lb_word_valid_q & lb_ing_word_ready_s0;

  // WRITE ORDERING TRACKER
  hb_tracker u_tracker (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .lb_trk_alloc_valid_s0   (lb_trk_alloc_valid_s0),
      .lb_trk_alloc_s0         (lb_trk_alloc_s0),
      .trk_lb_free_valid_q     (trk_lb_free_valid_q),
      .trk_lb_free_idx_q       (trk_lb_free_idx_q),
      .ing_trk_word_fire_s0    (ing_trk_word_fire_s0),
      .ing_trk_word_q          (ing_lb_word_q),
      .lb_trk_commit_ok_q      (lb_trk_commit_ok_q),
      .lb_trk_line_err_q       (lb_trk_line_err_q),
      .lb_trk_owned_set_q      (lb_trk_owned_set_q),
      .trk_lb_retire_valid_s0  (trk_lb_retire_valid_s0),
      .trk_lb_retire_s0        (trk_lb_retire_s0),
      .trk_lb_retire_lines_s0  (trk_lb_retire_lines_s0),
      .trk_ing_retire_valid_s0 (trk_ing_retire_valid_s0),
      .trk_ing_retire_s0       (trk_ing_retire_s0),
      .trk_lb_line_head_s0     (trk_lb_line_head_s0),
      .trk_lb_line_ready_s0    (trk_lb_line_ready_s0),
      .trk_lb_line_data_done_s0(trk_lb_line_data_done_s0),
      .trk_lb_rack_hold_s0     (trk_lb_rack_hold_s0),
      .reg_trk_drop_clear_q    (reg_trk_drop_clear_q),
      .trk_reg_port_busy_s0    (trk_reg_port_busy_s0),
      .trk_reg_drop_sticky_q   (trk_reg_drop_sticky_q),
      .trk_reg_err_q           (trk_reg_err_q)
  );

  // LINE BUFFER AND ALLOCATION
  hb_line_buffer u_line_buffer (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ing_lb_piece_valid_q    (ing_lb_piece_valid_q),
      .ing_lb_piece_q          (ing_lb_piece_q),
      .lb_ing_piece_ready_s0   (lb_ing_piece_ready_s0),
      .lb_ing_place_s0         (lb_ing_place_s0),
      .lb_trk_alloc_valid_s0   (lb_trk_alloc_valid_s0),
      .lb_trk_alloc_s0         (lb_trk_alloc_s0),
      .trk_lb_free_valid_q     (trk_lb_free_valid_q),
      .trk_lb_free_idx_q       (trk_lb_free_idx_q),
      .ing_lb_word_valid_q     (ing_lb_word_valid_q),
      .ing_lb_word_q           (ing_lb_word_q),
      .lb_ing_word_ready_s0    (lb_ing_word_ready_s0),
      .trk_lb_retire_valid_s0  (trk_lb_retire_valid_s0),
      .trk_lb_retire_s0        (trk_lb_retire_s0),
      .trk_lb_retire_lines_s0  (trk_lb_retire_lines_s0),
      .trk_lb_line_head_s0     (trk_lb_line_head_s0),
      .trk_lb_line_ready_s0    (trk_lb_line_ready_s0),
      .trk_lb_line_data_done_s0(trk_lb_line_data_done_s0),
      .trk_lb_rack_hold_s0     (trk_lb_rack_hold_s0),
      .lb_trk_commit_ok_q      (lb_trk_commit_ok_q),
      .lb_trk_line_err_q       (lb_trk_line_err_q),
      .lb_trk_owned_set_q      (lb_trk_owned_set_q),
      .lb_ace_own_valid_q      (lb_ace_own_valid_q),
      .lb_ace_own_q            (lb_ace_own_q),
      .ace_lb_own_ready_s0     (ace_lb_own_ready_s0),
      .lb_ace_wr_valid_s0      (lb_ace_wr_valid_s0),
      .lb_ace_wr_q             (lb_ace_wr_q),
      .ace_lb_wr_ready_s0      (ace_lb_wr_ready_s0),
      .ace_lb_fill_valid_q     (ace_lb_fill_valid_q),
      .ace_lb_fill_q           (ace_lb_fill_q),
      .ace_lb_wr_resp_valid_q  (ace_lb_wr_resp_valid_q),
      .ace_lb_wr_resp_q        (ace_lb_wr_resp_q),
      .lb_ace_rack_ok_s0       (lb_ace_rack_ok_s0),
      .ace_lb_ram_rd_valid_s0  (ace_lb_ram_rd_valid_s0),
      .ace_lb_ram_rd_s0        (ace_lb_ram_rd_s0),
      .lb_ace_ram_rd_ready_s0  (lb_ace_ram_rd_ready_s0),
      .lb_ace_ram_data_valid_s1(lb_ace_ram_data_valid_s1),
      .lb_ace_ram_data_s1      (lb_ace_ram_data_s1),
      .lb_snp_line_addr_q      (lb_snp_line_addr_q),
      .lb_snp_line_owned_s0    (lb_snp_line_owned_s0),
      .lb_snp_line_wb_issued_s0(lb_snp_line_wb_issued_s0),
      .lb_snp_line_dirty_s0    (lb_snp_line_dirty_s0),
      .snp_lb_freeze_s0        (snp_lb_freeze_s0),
      .snp_lb_take_valid_s1    (snp_lb_take_valid_s1),
      .snp_lb_take_s1          (snp_lb_take_s1),
      .snp_lb_unlock_s0        (snp_lb_unlock_s0),
      .snp_lb_ram_rd_valid_s0  (snp_lb_ram_rd_valid_s0),
      .snp_lb_ram_rd_s0        (snp_lb_ram_rd_s0),
      .lb_snp_ram_rd_ready_s0  (lb_snp_ram_rd_ready_s0),
      .lb_snp_ram_data_valid_s1(lb_snp_ram_data_valid_s1),
      .lb_snp_ram_data_s1      (lb_snp_ram_data_s1),
      .lb_rdp_line_held_s0     (lb_rdp_line_held_s0),
      .lb_rdp_line_addr_q      (lb_rdp_line_addr_q),
      .rdp_lb_line_close_s0    (rdp_lb_line_close_s0),
      .rdp_lb_wait_q           (rdp_lb_wait_q),
      .reg_lb_close_windows_q  (reg_lb_close_windows_q),
      .reg_all_drain_q         (reg_all_drain_q),
      .reg_lb_evict_cfg_q      (reg_lb_evict_cfg_q),
      .lb_reg_window_busy_s0   (lb_reg_window_busy_s0),
      .lb_reg_err_q            (lb_reg_err_q),
      .lb_reg_err_count_q      (lb_reg_err_count_q)
  );

  // ACE REQUEST AND WRITEBACK ENGINE
  hb_ace_master u_ace_master (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ace_arvalid             (ace_arvalid),
      .ace_arready             (ace_arready),
      .ace_arid                (ace_arid),
      .ace_araddr              (ace_araddr),
      .ace_arlen               (ace_arlen),
      .ace_arsize              (ace_arsize),
      .ace_arburst             (ace_arburst),
      .ace_arlock              (ace_arlock),
      .ace_arcache             (ace_arcache),
      .ace_arprot              (ace_arprot),
      .ace_arsnoop             (ace_arsnoop),
      .ace_ardomain            (ace_ardomain),
      .ace_arbar               (ace_arbar),
      .ace_rvalid              (ace_rvalid),
      .ace_rready              (ace_rready),
      .ace_rid                 (ace_rid),
      .ace_rdata               (ace_rdata),
      .ace_rresp               (ace_rresp),
      .ace_rlast               (ace_rlast),
      .ace_rack                (ace_rack),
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
      .lb_ace_own_valid_q      (lb_ace_own_valid_q),
      .lb_ace_own_q            (lb_ace_own_q),
      .ace_lb_own_ready_s0     (ace_lb_own_ready_s0),
      .lb_ace_wr_valid_s0      (lb_ace_wr_valid_s0),
      .lb_ace_wr_q             (lb_ace_wr_q),
      .ace_lb_wr_ready_s0      (ace_lb_wr_ready_s0),
      .ace_lb_fill_valid_q     (ace_lb_fill_valid_q),
      .ace_lb_fill_q           (ace_lb_fill_q),
      .ace_lb_wr_resp_valid_q  (ace_lb_wr_resp_valid_q),
      .ace_lb_wr_resp_q        (ace_lb_wr_resp_q),
      .lb_ace_rack_ok_s0       (lb_ace_rack_ok_s0),
      .ace_lb_ram_rd_valid_s0  (ace_lb_ram_rd_valid_s0),
      .ace_lb_ram_rd_s0        (ace_lb_ram_rd_s0),
      .lb_ace_ram_rd_ready_s0  (lb_ace_ram_rd_ready_s0),
      .lb_ace_ram_data_valid_s1(lb_ace_ram_data_valid_s1),
      .lb_ace_ram_data_s1      (lb_ace_ram_data_s1),
      .rdp_ace_ar_valid_q      (rdp_ace_ar_valid_q),
      .rdp_ace_ar_q            (rdp_ace_ar_q),
      .ace_rdp_ar_ready_s0     (ace_rdp_ar_ready_s0),
      .ace_rdp_r_valid_q       (ace_rdp_r_valid_q),
      .ace_rdp_r_q             (ace_rdp_r_q),
      .rdp_ace_own_hold_s0     (rdp_ace_own_hold_s0),
      .rdp_ace_wr_hold_s0      (rdp_ace_wr_hold_s0),
      .reg_ace_limits_q        (reg_ace_limits_q),
      .reg_all_drain_q         (reg_all_drain_q),
      .ace_reg_err_q           (ace_reg_err_q),
      .ace_reg_err_count_q     (ace_reg_err_count_q)
  );

  // SNOOP RESPONDER
  hb_snoop u_snoop (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ace_acvalid             (ace_acvalid),
      .ace_acready             (ace_acready),
      .ace_acaddr              (ace_acaddr),
      .ace_acsnoop             (ace_acsnoop),
      .ace_crvalid             (ace_crvalid),
      .ace_crready             (ace_crready),
      .ace_crresp              (ace_crresp),
      .ace_cdvalid             (ace_cdvalid),
      .ace_cdready             (ace_cdready),
      .ace_cddata              (ace_cddata),
      .ace_cdlast              (ace_cdlast),
      .lb_snp_line_addr_q      (lb_snp_line_addr_q),
      .lb_snp_line_owned_s0    (lb_snp_line_owned_s0),
      .lb_snp_line_wb_issued_s0(lb_snp_line_wb_issued_s0),
      .lb_snp_line_dirty_s0    (lb_snp_line_dirty_s0),
      .snp_lb_freeze_s0        (snp_lb_freeze_s0),
      .snp_lb_take_valid_s1    (snp_lb_take_valid_s1),
      .snp_lb_take_s1          (snp_lb_take_s1),
      .snp_lb_unlock_s0        (snp_lb_unlock_s0),
      .snp_lb_ram_rd_valid_s0  (snp_lb_ram_rd_valid_s0),
      .snp_lb_ram_rd_s0        (snp_lb_ram_rd_s0),
      .lb_snp_ram_rd_ready_s0  (lb_snp_ram_rd_ready_s0),
      .lb_snp_ram_data_valid_s1(lb_snp_ram_data_valid_s1),
      .lb_snp_ram_data_s1      (lb_snp_ram_data_s1),
      .snp_reg_err_q           (snp_reg_err_q)
  );

  // READ PATH
  hb_read_path u_read_path (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ing_rdp_req_valid_q (ing_rdp_req_valid_q),
      .ing_rdp_req_q       (ing_rdp_req_q),
      .rdp_ing_req_ready_s0(rdp_ing_req_ready_s0),
      .lb_rdp_line_held_s0 (lb_rdp_line_held_s0),
      .lb_rdp_line_addr_q  (lb_rdp_line_addr_q),
      .rdp_lb_line_close_s0(rdp_lb_line_close_s0),
      .rdp_lb_wait_q       (rdp_lb_wait_q),
      .rdp_ace_ar_valid_q  (rdp_ace_ar_valid_q),
      .rdp_ace_ar_q        (rdp_ace_ar_q),
      .ace_rdp_ar_ready_s0 (ace_rdp_ar_ready_s0),
      .ace_rdp_r_valid_q   (ace_rdp_r_valid_q),
      .ace_rdp_r_q         (ace_rdp_r_q),
      .lb_ace_own_q        (lb_ace_own_q),
      .lb_ace_wr_q         (lb_ace_wr_q),
      .rdp_ace_own_hold_s0 (rdp_ace_own_hold_s0),
      .rdp_ace_wr_hold_s0  (rdp_ace_wr_hold_s0),
      .dev_rvalid          (dev_rvalid),
      .dev_rready          (dev_rready),
      .dev_rid             (dev_rid),
      .dev_rdata           (dev_rdata),
      .dev_rresp           (dev_rresp),
      .dev_rlast           (dev_rlast),
      .rdp_reg_port_busy_s0(rdp_reg_port_busy_s0),
      .rdp_reg_err_q       (rdp_reg_err_q),
      .rdp_reg_err_count_q (rdp_reg_err_count_q)
  );

  // The snoop protection bits carry nothing the bridge needs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^ace_acprot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
