[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 16
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D HB_NUM_LINES=2 -D HB_NUM_TRK=4 -D HB_NUM_WINDOWS=2 -D HB_AXI_ID_W=1 hb_pkg.sv hb_fifo.sv hb_ingress_pkg.sv hb_ingress_decode.sv hb_ingress_aw.sv hb_ingress_piece.sv hb_ingress_wpath.sv hb_ingress_bq.sv hb_ingress_ar.sv hb_ingress_port.sv hb_ingress.sv hb_tracker_pkg.sv hb_tracker_arb.sv hb_tracker.sv hb_checker_pkg.sv hb_ingress_trk_formal.sv --top hb_ingress_trk_formal
prep -top hb_ingress_trk_formal
async2sync

[files]
rtl/hb_pkg.sv
rtl/hb_fifo.sv
rtl/hb_ingress_pkg.sv
rtl/hb_ingress_decode.sv
rtl/hb_ingress_aw.sv
rtl/hb_ingress_piece.sv
rtl/hb_ingress_wpath.sv
rtl/hb_ingress_bq.sv
rtl/hb_ingress_ar.sv
rtl/hb_ingress_port.sv
rtl/hb_ingress.sv
rtl/hb_tracker_pkg.sv
rtl/hb_tracker_arb.sv
rtl/hb_tracker.sv
dv/checkers/hb_checker_pkg.sv
dv/formal/hb_ingress_trk_formal.sv
