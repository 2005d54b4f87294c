[tasks]
prove
prove4
cover

[options]
prove: mode prove
prove: depth 3
prove4: mode prove
prove4: depth 3
cover: mode cover
cover: depth 24
vcd_sim on

[engines]
smtbmc yices

[script]
~prove4: read_slang -D HB_NUM_LINES=2 -D HB_NUM_TRK=4 -D HB_NUM_WINDOWS=2 -D HB_AXI_ID_W=1 hb_pkg.sv hb_lb_pkg.sv hb_ram_2p.sv hb_lb_alloc.sv hb_lb_ram_arb.sv hb_lb_evict.sv hb_lb_queue.sv hb_lb_state.sv hb_line_buffer.sv hb_tracker_pkg.sv hb_tracker_arb.sv hb_tracker.sv hb_snoop.sv hb_lb_snoop_formal.sv --top hb_lb_snoop_formal
prove4: read_slang -D HB_NUM_LINES=4 -D HB_NUM_TRK=4 -D HB_NUM_WINDOWS=2 -D HB_AXI_ID_W=1 hb_pkg.sv hb_lb_pkg.sv hb_ram_2p.sv hb_lb_alloc.sv hb_lb_ram_arb.sv hb_lb_evict.sv hb_lb_queue.sv hb_lb_state.sv hb_line_buffer.sv hb_tracker_pkg.sv hb_tracker_arb.sv hb_tracker.sv hb_snoop.sv hb_lb_snoop_formal.sv --top hb_lb_snoop_formal
prep -top hb_lb_snoop_formal
async2sync

[files]
rtl/hb_pkg.sv
rtl/hb_lb_pkg.sv
rtl/hb_ram_2p.sv
rtl/hb_lb_alloc.sv
rtl/hb_lb_ram_arb.sv
rtl/hb_lb_evict.sv
rtl/hb_lb_queue.sv
rtl/hb_lb_state.sv
rtl/hb_line_buffer.sv
rtl/hb_tracker_pkg.sv
rtl/hb_tracker_arb.sv
rtl/hb_tracker.sv
rtl/hb_snoop.sv
dv/formal/hb_lb_snoop_formal.sv
