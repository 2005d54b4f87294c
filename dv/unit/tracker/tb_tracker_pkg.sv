// Stimulus, reference model and shared types of the tracker unit testbench.
package tb_tracker_pkg;
  import hb_pkg::*;

  // Stimulus and observation records carry every port field, and each check reads only some.
  /* verilator lint_off UNUSEDSIGNAL */
  // Class members written through handles read as undriven to the lint pass.
  /* verilator lint_off UNDRIVEN */

  // ONE CYCLE OF TRACKER INPUTS
  typedef struct packed {
    logic                      alloc_valid;
    trk_alloc_t                alloc;
    logic [NUM_PORTS-1:0]      word_fire;
    dev_word_t [NUM_PORTS-1:0] word;
    logic [NUM_LINES-1:0]      commit_ok;
    logic [NUM_LINES-1:0]      line_err;
    logic [NUM_LINES-1:0]      owned_set;
    logic [NUM_PORTS-1:0]      drop_clear;
    logic [31:0]               alloc_burst;  // burst serial of the placed piece, not driven
  } trk_stim_t;

  // ONE CYCLE OF TRACKER OUTPUTS
  typedef struct packed {
    logic                          free_valid;
    logic [TRK_IDX_W-1:0]          free_idx;
    logic [NUM_PORTS-1:0]          retire_valid;
    retire_t [NUM_PORTS-1:0]       retire;
    logic [NUM_PORTS-1:0]          report_valid;
    piece_retire_t [NUM_PORTS-1:0] report;
    logic [NUM_LINES-1:0]          head;
    logic [NUM_LINES-1:0]          ready;
    logic [NUM_LINES-1:0]          datadone;
    logic [NUM_LINES-1:0]          rack_hold;
    logic [NUM_PORTS-1:0]          port_busy;
    logic [NUM_PORTS-1:0]          drop_sticky;
    err_event_t                    err;
  } trk_obs_t;

  `include "tb_rng.svh"
  `include "tb_piece.svh"
  `include "tb_ref_model.svh"
  `include "tb_stimulus.svh"

endpackage
