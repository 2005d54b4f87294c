// Unit testbench of the line buffer and allocation stage.
module tb_line_buffer;
  import hb_pkg::*;
  import tb_line_buffer_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_lb_if vif (.clk(clk));

  // The tracker sends each retire as a line bit as well
  logic [NUM_PORTS-1:0][NUM_LINES-1:0] retire_lines;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      retire_lines[p] = '0;
      if (vif.trk_lb_retire_valid_s0[p]) retire_lines[p][vif.trk_lb_retire_s0[p].line] = 1'b1;
    end
  end

  hb_line_buffer u_dut (
      .clk                     (clk),
      .rst_n                   (vif.rst_n),
      .ing_lb_piece_valid_q    (vif.ing_lb_piece_valid_q),
      .ing_lb_piece_q          (vif.ing_lb_piece_q),
      .lb_ing_piece_ready_s0   (vif.lb_ing_piece_ready_s0),
      .lb_ing_place_s0         (vif.lb_ing_place_s0),
      .lb_trk_alloc_valid_s0   (vif.lb_trk_alloc_valid_s0),
      .lb_trk_alloc_s0         (vif.lb_trk_alloc_s0),
      .trk_lb_free_valid_q     (vif.trk_lb_free_valid_q),
      .trk_lb_free_idx_q       (vif.trk_lb_free_idx_q),
      .ing_lb_word_valid_q     (vif.ing_lb_word_valid_q),
      .ing_lb_word_q           (vif.ing_lb_word_q),
      .lb_ing_word_ready_s0    (vif.lb_ing_word_ready_s0),
      .trk_lb_retire_valid_s0  (vif.trk_lb_retire_valid_s0),
      .trk_lb_retire_s0        (vif.trk_lb_retire_s0),
      .trk_lb_retire_lines_s0  (retire_lines),
      .trk_lb_line_head_s0     (vif.trk_lb_line_head_s0),
      .trk_lb_line_ready_s0    (vif.trk_lb_line_ready_s0),
      .trk_lb_line_data_done_s0(vif.trk_lb_line_data_done_s0),
      .trk_lb_rack_hold_s0     (vif.trk_lb_rack_hold_s0),
      .lb_trk_commit_ok_q      (vif.lb_trk_commit_ok_q),
      .lb_trk_line_err_q       (vif.lb_trk_line_err_q),
      .lb_trk_owned_set_q      (vif.lb_trk_owned_set_q),
      .lb_ace_own_valid_q      (vif.lb_ace_own_valid_q),
      .lb_ace_own_q            (vif.lb_ace_own_q),
      .ace_lb_own_ready_s0     (vif.ace_lb_own_ready_s0),
      .lb_ace_wr_valid_s0      (vif.lb_ace_wr_valid_s0),
      .lb_ace_wr_q             (vif.lb_ace_wr_q),
      .ace_lb_wr_ready_s0      (vif.ace_lb_wr_ready_s0),
      .ace_lb_fill_valid_q     (vif.ace_lb_fill_valid_q),
      .ace_lb_fill_q           (vif.ace_lb_fill_q),
      .ace_lb_wr_resp_valid_q  (vif.ace_lb_wr_resp_valid_q),
      .ace_lb_wr_resp_q        (vif.ace_lb_wr_resp_q),
      .lb_ace_rack_ok_s0       (vif.lb_ace_rack_ok_s0),
      .ace_lb_ram_rd_valid_s0  (vif.ace_lb_ram_rd_valid_s0),
      .ace_lb_ram_rd_s0        (vif.ace_lb_ram_rd_s0),
      .lb_ace_ram_rd_ready_s0  (vif.lb_ace_ram_rd_ready_s0),
      .lb_ace_ram_data_valid_s1(vif.lb_ace_ram_data_valid_s1),
      .lb_ace_ram_data_s1      (vif.lb_ace_ram_data_s1),
      .lb_snp_line_addr_q      (vif.lb_snp_line_addr_q),
      .lb_snp_line_owned_s0    (vif.lb_snp_line_owned_s0),
      .lb_snp_line_wb_issued_s0(vif.lb_snp_line_wb_issued_s0),
      .lb_snp_line_dirty_s0    (vif.lb_snp_line_dirty_s0),
      .snp_lb_freeze_s0        (1'b0),
      .snp_lb_take_valid_s1    (vif.snp_lb_take_valid_s1),
      .snp_lb_take_s1          (vif.snp_lb_take_s1),
      .snp_lb_unlock_s0        (vif.snp_lb_unlock_s0),
      .snp_lb_ram_rd_valid_s0  (vif.snp_lb_ram_rd_valid_s0),
      .snp_lb_ram_rd_s0        (vif.snp_lb_ram_rd_s0),
      .lb_snp_ram_rd_ready_s0  (vif.lb_snp_ram_rd_ready_s0),
      .lb_snp_ram_data_valid_s1(vif.lb_snp_ram_data_valid_s1),
      .lb_snp_ram_data_s1      (vif.lb_snp_ram_data_s1),
      .lb_rdp_line_held_s0     (vif.lb_rdp_line_held_s0),
      .lb_rdp_line_addr_q      (vif.lb_rdp_line_addr_q),
      .rdp_lb_line_close_s0    (vif.rdp_lb_line_close_s0),
      .rdp_lb_wait_q           ('0),
      .reg_lb_close_windows_q  (vif.reg_lb_close_windows_q),
      .reg_all_drain_q         (vif.reg_all_drain_q),
      .reg_lb_evict_cfg_q      (vif.reg_lb_evict_cfg_q),
      .lb_reg_window_busy_s0   (vif.lb_reg_window_busy_s0),
      .lb_reg_err_q            (vif.lb_reg_err_q),
      .lb_reg_err_count_q      (vif.lb_reg_err_count_q)
  );

  // TEST
  initial begin
    lb_env       env;
    string       test_name;
    int unsigned seed;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env = new(vif, test_name, seed);
    env.run();
    $finish;
  end

endmodule
