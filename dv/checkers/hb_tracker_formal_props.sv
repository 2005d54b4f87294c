// Shadow-state ordering, ownership and progress properties of the write ordering tracker.
module hb_tracker_formal_props
  import hb_pkg::*;
  import hb_tracker_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       lb_trk_alloc_valid_s0,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the entry index, stream, kind, line and last flag of a placement and the entry
    // index and end flag of a word are used.
    input trk_alloc_t                 lb_trk_alloc_s0,
    input logic       [NUM_PORTS-1:0] ing_trk_word_fire_s0,
    input dev_word_t  [NUM_PORTS-1:0] ing_trk_word_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_LINES-1:0] lb_trk_commit_ok_q,
    input logic       [NUM_LINES-1:0] lb_trk_line_err_q,
    input logic       [NUM_PORTS-1:0] trk_lb_retire_valid_s0,
    input retire_t    [NUM_PORTS-1:0] trk_lb_retire_s0,
    input logic                       trk_lb_free_valid_q,
    input trk_vec_t                   live_s0
);

  localparam int unsigned WAIT_W = TRK_IDX_W + 1;
  localparam int unsigned WAIT_MAX = NUM_TRK - 1;  // cycles an eligible entry may be passed over

  typedef struct packed {
    logic                  live;
    logic [PORT_IDX_W-1:0] port;
    logic [AXI_ID_W-1:0]   id;
    logic                  strict;
    logic                  coherent;
    logic [LINE_IDX_W-1:0] line;
    logic                  last;
    logic                  open;       // its burst has more pieces to come
    logic                  done;
    logic                  must_drop;  // an error reached an entry it waits for
  } shadow_t;

  // SHADOW STATE
  trk_vec_t [  NUM_TRK-1:0]                sibling_q;  // row i holds the older pieces of its burst
  trk_vec_t [  NUM_TRK-1:0]                sibling_d;
  shadow_t  [  NUM_TRK-1:0]                shadow_q;
  shadow_t  [  NUM_TRK-1:0]                shadow_d;
  trk_vec_t [  NUM_TRK-1:0]                older_q;  // row i holds the entries placed before i
  trk_vec_t [  NUM_TRK-1:0]                older_d;
  logic     [  NUM_TRK-1:0][   WAIT_W-1:0] wait_q;
  logic     [  NUM_TRK-1:0][   WAIT_W-1:0] wait_d;

  // EVENTS OF THIS CYCLE
  trk_vec_t                                alloc_onehot_s0;
  trk_vec_t                                retire_onehot_s0;
  trk_vec_t                                drop_stream_s0;
  trk_vec_t                                shadow_live_s0;
  trk_vec_t                                alloc_stream_drop_s0;
  trk_vec_t                                alloc_sibling_s0;
  trk_vec_t                                word_done_s0;
  trk_vec_t                                progress_s0;
  logic     [NUM_PORTS-1:0][TRK_IDX_W-1:0] retire_idx_s0;
  logic     [NUM_PORTS-1:0]                older_live_s0;
  logic                                    waited_too_long_s0;
  shadow_t                                 alloc_view_s0;

  // STREAM RELATION
  // A stream is named by port, ID and mode alone.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_stream(input shadow_t older, input shadow_t younger);
    return older.live & (older.port == younger.port)
         & (older.strict | younger.strict | (older.id == younger.id));
  endfunction

  // A piece waits for an older piece of its stream, except that the pieces of one non-coherent
  // burst do not wait for each other.
  function automatic logic waits_for(input shadow_t older, input shadow_t younger,
                                     input logic sibling);
    return same_stream(older, younger) & (younger.coherent | ~sibling);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    alloc_view_s0          = '0;
    alloc_view_s0.live     = 1'b1;
    alloc_view_s0.port     = lb_trk_alloc_s0.port;
    alloc_view_s0.id       = lb_trk_alloc_s0.piece.id;
    alloc_view_s0.strict   = lb_trk_alloc_s0.piece.strict;
    alloc_view_s0.coherent = lb_trk_alloc_s0.piece.coherent;
    alloc_view_s0.line     = lb_trk_alloc_s0.line;
    alloc_view_s0.last     = lb_trk_alloc_s0.piece.last;
    alloc_view_s0.open     = ~lb_trk_alloc_s0.piece.last;
  end

  // SHADOW EVENTS
  always_comb begin
    alloc_onehot_s0  = lb_trk_alloc_valid_s0 ? (trk_vec_t'(1) << lb_trk_alloc_s0.trk) : '0;
    retire_onehot_s0 = '0;
    drop_stream_s0   = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      retire_idx_s0[p] = trk_lb_retire_s0[p].trk;
      if (trk_lb_retire_valid_s0[p]) retire_onehot_s0[retire_idx_s0[p]] = 1'b1;
    end
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      shadow_live_s0[i] = shadow_q[i].live;
      alloc_stream_drop_s0[i] = waits_for(shadow_q[i], alloc_view_s0, alloc_sibling_s0[i]) &
          (shadow_q[i].must_drop | (retire_onehot_s0[i] & lb_trk_line_err_q[shadow_q[i].line]));
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (trk_lb_retire_valid_s0[p] && trk_lb_retire_s0[p].drop
            && older_q[i][retire_idx_s0[p]]
            && waits_for(
                shadow_q[retire_idx_s0[p]], shadow_q[i], sibling_q[i][retire_idx_s0[p]]
            )) begin
          drop_stream_s0[i] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    word_done_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (ing_trk_word_fire_s0[p] && ing_trk_word_q[p].piece_end) begin
        word_done_s0[ing_trk_word_q[p].trk] = 1'b1;
      end
    end
  end

  // SHADOW NEXT STATE
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      shadow_d[i] = shadow_q[i];
      if (alloc_onehot_s0[i]) begin
        shadow_d[i]           = alloc_view_s0;
        shadow_d[i].must_drop = lb_trk_line_err_q[lb_trk_alloc_s0.line] | |alloc_stream_drop_s0;
      end else if (retire_onehot_s0[i]) begin
        shadow_d[i].live = 1'b0;
      end else if (shadow_q[i].live) begin
        shadow_d[i].done = shadow_q[i].done | word_done_s0[i];
        shadow_d[i].must_drop = shadow_q[i].must_drop | drop_stream_s0[i]
                              | lb_trk_line_err_q[shadow_q[i].line];
      end
      if (lb_trk_alloc_valid_s0 && lb_trk_alloc_s0.piece.last && !alloc_onehot_s0[i]
          && (shadow_q[i].port == lb_trk_alloc_s0.port)) begin
        shadow_d[i].open = 1'b0;
      end
    end
  end

  // PLACEMENT ORDER
  // A placed entry is younger than every entry, so its column clears in every row.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      older_d[i] = alloc_onehot_s0[i] ? (shadow_live_s0 & ~retire_onehot_s0)
                                      : (older_q[i] & ~alloc_onehot_s0);
    end
  end

  // BURSTS
  // A port places the pieces of a burst one after another, so the live pieces of its open
  // burst are the older pieces of a new piece's burst.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      alloc_sibling_s0[i] = shadow_q[i].live & shadow_q[i].open
                          & (shadow_q[i].port == lb_trk_alloc_s0.port);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      sibling_d[i] = alloc_onehot_s0[i] ? (alloc_sibling_s0 & ~retire_onehot_s0)
                                        : (sibling_q[i] & ~alloc_onehot_s0);
    end
  end

  // ORDER AND PROGRESS
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      older_live_s0[p] = 1'b0;
      for (int unsigned j = 0; j < NUM_TRK; j++) begin
        if (older_q[retire_idx_s0[p]][j] && waits_for(
                shadow_q[j], shadow_q[retire_idx_s0[p]], sibling_q[retire_idx_s0[p]][j]
            )) begin
          older_live_s0[p] = 1'b1;
        end
      end
    end
    waited_too_long_s0 = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      progress_s0[i] = shadow_q[i].live & shadow_q[i].done
                     & lb_trk_commit_ok_q[shadow_q[i].line]
                     & ~lb_trk_line_err_q[shadow_q[i].line];
      for (int unsigned j = 0; j < NUM_TRK; j++) begin
        if (older_q[i][j] && waits_for(shadow_q[j], shadow_q[i], sibling_q[i][j])) begin
          progress_s0[i] = 1'b0;
        end
      end
      wait_d[i] = (progress_s0[i] && !retire_onehot_s0[i]) ? wait_q[i] + 1'b1 : '0;
      if (wait_q[i] > WAIT_W'(WAIT_MAX)) waited_too_long_s0 = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      older_q <= '0;
      wait_q <= '0;
      sibling_q <= '0;
    end else begin
      shadow_q <= shadow_d;
      older_q <= older_d;
      wait_q <= wait_d;
      sibling_q <= sibling_d;
    end
  end

  // RETIRE PER PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    retire_in_order_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |-> !older_live_s0[p]);

    retire_once_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |-> shadow_q[retire_idx_s0[p]].live);

    retire_port_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |-> (shadow_q[retire_idx_s0[p]].port == PORT_IDX_W'(p)));

    retire_after_data_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |-> shadow_q[retire_idx_s0[p]].done);

    error_drops_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (trk_lb_retire_valid_s0[p] && shadow_q[retire_idx_s0[p]].must_drop) |->
        trk_lb_retire_s0[p].drop);
  end

  // LIVE SET AND FREE ENTRY
  live_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n) live_s0 == shadow_live_s0);

  free_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) trk_lb_free_valid_q == !(&shadow_live_s0));

  alloc_to_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_trk_alloc_valid_s0 |-> !shadow_live_s0[lb_trk_alloc_s0.trk]);

  // PROGRESS
  eligible_retires_a :
  assert property (@(posedge clk) disable iff (!rst_n) !waited_too_long_s0);

endmodule

bind hb_tracker hb_tracker_formal_props u_hb_tracker_formal_props (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .lb_trk_alloc_valid_s0 (lb_trk_alloc_valid_s0),
    .lb_trk_alloc_s0       (lb_trk_alloc_s0),
    .ing_trk_word_fire_s0  (ing_trk_word_fire_s0),
    .ing_trk_word_q        (ing_trk_word_q),
    .lb_trk_commit_ok_q    (lb_trk_commit_ok_q),
    .lb_trk_line_err_q     (lb_trk_line_err_q),
    .trk_lb_retire_valid_s0(trk_lb_retire_valid_s0),
    .trk_lb_retire_s0      (trk_lb_retire_s0),
    .trk_lb_free_valid_q   (trk_lb_free_valid_q),
    .live_s0               (live_s0)
);
