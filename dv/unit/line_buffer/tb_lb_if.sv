// Signals between the line buffer and its testbench neighbours.
interface tb_lb_if
  import hb_pkg::*;
(
    // Classes drive and read these through a virtual interface.
    /* verilator lint_off UNDRIVEN */
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk
);
  logic                             rst_n;
  logic           [  NUM_PORTS-1:0] ing_lb_piece_valid_q;
  piece_t         [  NUM_PORTS-1:0] ing_lb_piece_q;
  logic           [  NUM_PORTS-1:0] lb_ing_piece_ready_s0;
  place_t                           lb_ing_place_s0;
  logic                             lb_trk_alloc_valid_s0;
  trk_alloc_t                       lb_trk_alloc_s0;
  logic                             trk_lb_free_valid_q;
  logic           [  TRK_IDX_W-1:0] trk_lb_free_idx_q;
  logic           [  NUM_PORTS-1:0] ing_lb_word_valid_q;
  dev_word_t      [  NUM_PORTS-1:0] ing_lb_word_q;
  logic           [  NUM_PORTS-1:0] lb_ing_word_ready_s0;
  logic           [  NUM_PORTS-1:0] trk_lb_retire_valid_s0;
  retire_t        [  NUM_PORTS-1:0] trk_lb_retire_s0;
  logic           [  NUM_LINES-1:0] trk_lb_line_head_s0;
  logic           [  NUM_LINES-1:0] trk_lb_line_ready_s0;
  logic           [  NUM_LINES-1:0] trk_lb_line_data_done_s0;
  logic           [  NUM_LINES-1:0] trk_lb_rack_hold_s0;
  logic           [  NUM_LINES-1:0] lb_trk_commit_ok_q;
  logic           [  NUM_LINES-1:0] lb_trk_line_err_q;
  logic           [  NUM_LINES-1:0] lb_trk_owned_set_q;
  logic                             lb_ace_own_valid_q;
  own_req_t                         lb_ace_own_q;
  logic                             ace_lb_own_ready_s0;
  logic                             lb_ace_wr_valid_s0;
  wr_req_t                          lb_ace_wr_q;
  logic                             ace_lb_wr_ready_s0;
  logic                             ace_lb_fill_valid_q;
  fill_t                            ace_lb_fill_q;
  logic                             ace_lb_wr_resp_valid_q;
  wr_resp_t                         ace_lb_wr_resp_q;
  logic           [  NUM_LINES-1:0] lb_ace_rack_ok_s0;
  logic                             ace_lb_ram_rd_valid_s0;
  ram_rd_t                          ace_lb_ram_rd_s0;
  logic                             lb_ace_ram_rd_ready_s0;
  logic                             lb_ace_ram_data_valid_s1;
  logic           [ ACE_DATA_W-1:0] lb_ace_ram_data_s1;
  line_addr_vec_t                   lb_snp_line_addr_q;
  logic           [  NUM_LINES-1:0] lb_snp_line_owned_s0;
  logic           [  NUM_LINES-1:0] lb_snp_line_wb_issued_s0;
  logic           [  NUM_LINES-1:0] lb_snp_line_dirty_s0;
  logic                             snp_lb_take_valid_s1;
  snp_take_t                        snp_lb_take_s1;
  logic                             snp_lb_unlock_s0;
  logic                             snp_lb_ram_rd_valid_s0;
  ram_rd_t                          snp_lb_ram_rd_s0;
  logic                             lb_snp_ram_rd_ready_s0;
  logic                             lb_snp_ram_data_valid_s1;
  logic           [ ACE_DATA_W-1:0] lb_snp_ram_data_s1;
  logic           [  NUM_LINES-1:0] lb_rdp_line_held_s0;
  logic           [  NUM_LINES-1:0] rdp_lb_line_close_s0;
  line_addr_vec_t                   lb_rdp_line_addr_q;
  logic           [NUM_WINDOWS-1:0] reg_lb_close_windows_q;
  logic                             reg_all_drain_q;
  evict_cfg_t                       reg_lb_evict_cfg_q;
  logic                             lb_reg_window_busy_s0;
  err_event_t                       lb_reg_err_q;
  err_count_t                       lb_reg_err_count_q;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */
endinterface
