dv/checkers/hb_checker_pkg.sv
dv/checkers/hb_ace_master_checker.sv
dv/checkers/hb_ace_port_checker.sv
dv/checkers/hb_apb_port_checker.sv
dv/checkers/hb_axi_port_checker.sv
dv/checkers/hb_fifo_checker.sv
dv/checkers/hb_ingress_checker.sv
dv/checkers/hb_line_buffer_checker.sv
dv/checkers/hb_ram_2p_checker.sv
dv/checkers/hb_regs_checker.sv
dv/checkers/hb_snoop_checker.sv
dv/checkers/hb_tracker_checker.sv
dv/checkers/hb_tracker_formal_props.sv
dv/checkers/hb_burst_order_checker.sv
dv/checkers/hb_ownership_checker.sv
dv/checkers/hb_exactly_once_checker.sv
dv/checkers/hb_response_bound_checker.sv
dv/checkers/hb_rack_bound_checker.sv
dv/checkers/hb_apply_bound_checker.sv
dv/checkers/hb_apply_close_checker.sv
dv/checkers/hb_read_path_checker.sv
dv/checkers/hb_cover_points.sv
