// Formal harness of the write ordering tracker with shadow entry state.
module hb_tracker_formal
  import hb_pkg::*;
  import hb_tracker_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       lb_trk_alloc_valid_s0,
    input trk_alloc_t                 lb_trk_alloc_s0,
    input logic       [NUM_PORTS-1:0] ing_trk_word_fire_s0,
    input dev_word_t  [NUM_PORTS-1:0] ing_trk_word_q,
    input logic       [NUM_LINES-1:0] lb_trk_commit_ok_q,
    input logic       [NUM_LINES-1:0] lb_trk_line_err_q,
    input logic       [NUM_LINES-1:0] lb_trk_owned_set_q,
    input logic       [NUM_PORTS-1:0] reg_trk_drop_clear_q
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
    logic [BQ_IDX_W-1:0]   bq;
    logic                  open;       // its burst has more pieces to come
    logic                  done;
    logic                  burst_err;  // WLAST error on its last word
    logic                  must_drop;  // an error reached an entry it waits for
  } shadow_t;

  // DUT OUTPUTS
  logic trk_lb_free_valid_q;
  logic [TRK_IDX_W-1:0] trk_lb_free_idx_q;
  logic [NUM_PORTS-1:0] trk_lb_retire_valid_s0;
  retire_t [NUM_PORTS-1:0] trk_lb_retire_s0;
  logic [NUM_PORTS-1:0] trk_ing_retire_valid_s0;
  piece_retire_t [NUM_PORTS-1:0] trk_ing_retire_s0;
  logic [NUM_LINES-1:0] trk_lb_line_head_s0;
  logic [NUM_LINES-1:0] trk_lb_line_ready_s0;
  logic [NUM_LINES-1:0] trk_lb_line_data_done_s0;
  logic [NUM_LINES-1:0] trk_lb_rack_hold_s0;
  logic [NUM_PORTS-1:0] trk_reg_port_busy_s0;
  logic [NUM_PORTS-1:0] trk_reg_drop_sticky_q;
  err_event_t trk_reg_err_q;

  // SHADOW STATE
  logic init_q = 1'b1;
  shadow_t [NUM_TRK-1:0] shadow_q;
  shadow_t [NUM_TRK-1:0] shadow_d;
  trk_vec_t [NUM_TRK-1:0] older_q;  // row i holds the entries placed before i
  trk_vec_t [NUM_TRK-1:0] older_d;
  trk_vec_t [NUM_TRK-1:0] sibling_q;  // row i holds the older pieces of its burst
  trk_vec_t [NUM_TRK-1:0] sibling_d;
  logic [NUM_TRK-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_TRK-1:0][WAIT_W-1:0] wait_d;
  logic [NUM_LINES-1:0] line_err_prev_q;

  // EVENTS OF THIS CYCLE
  trk_vec_t alloc_onehot_s0;
  trk_vec_t retire_onehot_s0;
  trk_vec_t drop_stream_s0;
  trk_vec_t shadow_live_s0;
  trk_vec_t alloc_stream_drop_s0;
  trk_vec_t alloc_sibling_s0;
  trk_vec_t word_done_s0;
  trk_vec_t word_err_s0;
  trk_vec_t progress_s0;
  logic [NUM_PORTS-1:0][TRK_IDX_W-1:0] retire_idx_s0;

  // VIOLATIONS
  logic order_bad_s0;
  logic once_bad_s0;
  logic lost_bad_s0;
  logic port_bad_s0;
  logic poison_bad_s0;
  logic place_bad_s0;
  logic data_bad_s0;
  logic progress_bad_s0;
  logic report_bad_s0;
  logic order_bad_q;
  logic once_bad_q;
  logic lost_bad_q;
  logic port_bad_q;
  logic poison_bad_q;
  logic place_bad_q;
  logic data_bad_q;
  logic progress_bad_q;
  logic report_bad_q;

  hb_tracker u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lb_trk_alloc_valid_s0   (lb_trk_alloc_valid_s0),
      .lb_trk_alloc_s0         (lb_trk_alloc_s0),
      .trk_lb_free_valid_q     (trk_lb_free_valid_q),
      .trk_lb_free_idx_q       (trk_lb_free_idx_q),
      .ing_trk_word_fire_s0    (ing_trk_word_fire_s0),
      .ing_trk_word_q          (ing_trk_word_q),
      .lb_trk_commit_ok_q      (lb_trk_commit_ok_q),
      .lb_trk_line_err_q       (lb_trk_line_err_q),
      .lb_trk_owned_set_q      (lb_trk_owned_set_q),
      .trk_lb_retire_valid_s0  (trk_lb_retire_valid_s0),
      .trk_lb_retire_s0        (trk_lb_retire_s0),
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

  function automatic shadow_t alloc_view(input trk_alloc_t alloc);
    shadow_t view;
    view          = '0;
    view.live     = 1'b1;
    view.port     = alloc.port;
    view.id       = alloc.piece.id;
    view.strict   = alloc.piece.strict;
    view.coherent = alloc.piece.coherent;
    view.line     = alloc.line;
    view.last     = alloc.piece.last;
    view.bq       = alloc.piece.bq;
    view.open     = ~alloc.piece.last;
    return view;
  endfunction

  // INPUT CONSTRAINTS
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_comb begin
    if (lb_trk_alloc_valid_s0) begin
      assume (trk_lb_free_valid_q);
      assume (lb_trk_alloc_s0.trk == trk_lb_free_idx_q);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_word
    always_comb begin
      if (ing_trk_word_fire_s0[p]) begin
        assume (shadow_q[ing_trk_word_q[p].trk].live);
        assume (!shadow_q[ing_trk_word_q[p].trk].done);
        assume (shadow_q[ing_trk_word_q[p].trk].port == PORT_IDX_W'(p));
      end
    end
  end

  always_comb begin
    assume ((lb_trk_line_err_q & line_err_prev_q) == '0);
  end

  // A port places the pieces of a burst one after another with the burst's stream and B entry,
  // and a B entry is reused only once every piece of its burst has retired.
  for (genvar i = 0; i < NUM_TRK; i++) begin : g_burst
    always_comb begin
      if (lb_trk_alloc_valid_s0 && shadow_q[i].live
          && (shadow_q[i].port == lb_trk_alloc_s0.port)) begin
        if (alloc_sibling_s0[i]) begin
          assume (shadow_q[i].id == lb_trk_alloc_s0.piece.id);
          assume (shadow_q[i].strict == lb_trk_alloc_s0.piece.strict);
          assume (shadow_q[i].coherent == lb_trk_alloc_s0.piece.coherent);
          assume (shadow_q[i].bq == lb_trk_alloc_s0.piece.bq);
        end else begin
          assume (shadow_q[i].bq != lb_trk_alloc_s0.piece.bq);
        end
      end
    end
  end

  // SHADOW EVENTS
  always_comb begin
    alloc_onehot_s0  = lb_trk_alloc_valid_s0 ? (trk_vec_t'(1) << lb_trk_alloc_s0.trk) : '0;
    retire_onehot_s0 = '0;
    drop_stream_s0   = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      retire_idx_s0[p] = trk_lb_retire_s0[p].trk;
      if (trk_lb_retire_valid_s0[p]) begin
        retire_onehot_s0[retire_idx_s0[p]] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      shadow_live_s0[i] = shadow_q[i].live;
      alloc_stream_drop_s0[i] =
          waits_for(shadow_q[i], alloc_view(lb_trk_alloc_s0), alloc_sibling_s0[i]) &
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
    word_err_s0  = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (ing_trk_word_fire_s0[p] && ing_trk_word_q[p].piece_end) begin
        word_done_s0[ing_trk_word_q[p].trk] = 1'b1;
      end
      if (ing_trk_word_fire_s0[p] && ing_trk_word_q[p].burst_err) begin
        word_err_s0[ing_trk_word_q[p].trk] = 1'b1;
      end
    end
  end

  // SHADOW NEXT STATE
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      shadow_d[i] = shadow_q[i];
      if (alloc_onehot_s0[i]) begin
        shadow_d[i]           = alloc_view(lb_trk_alloc_s0);
        shadow_d[i].must_drop = lb_trk_line_err_q[lb_trk_alloc_s0.line] | |alloc_stream_drop_s0;
      end else if (retire_onehot_s0[i]) begin
        shadow_d[i].live = 1'b0;
      end else if (shadow_q[i].live) begin
        shadow_d[i].done = shadow_q[i].done | word_done_s0[i];
        shadow_d[i].burst_err = shadow_q[i].burst_err | word_err_s0[i];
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
  // The live pieces of a port's open burst are the older pieces of a new piece's burst.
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

  // PROGRESS CONDITION
  always_comb begin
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
    end
  end

  // PROPERTY CHECKS
  always_comb begin
    order_bad_s0  = 1'b0;
    once_bad_s0   = &trk_lb_retire_valid_s0 && (retire_idx_s0[0] == retire_idx_s0[1]);
    port_bad_s0   = 1'b0;
    poison_bad_s0 = 1'b0;
    data_bad_s0   = 1'b0;
    report_bad_s0 = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (trk_ing_retire_valid_s0[p] != trk_lb_retire_valid_s0[p]) report_bad_s0 = 1'b1;
      if (trk_lb_retire_valid_s0[p] && ((trk_ing_retire_s0[p].bq != shadow_q[retire_idx_s0[p]].bq)
          || (trk_ing_retire_s0[p].err != (trk_lb_retire_s0[p].drop
                                            | shadow_q[retire_idx_s0[p]].burst_err)))) begin
        report_bad_s0 = 1'b1;
      end
      if (trk_lb_retire_valid_s0[p]) begin
        for (int unsigned j = 0; j < NUM_TRK; j++) begin
          if (older_q[retire_idx_s0[p]][j] && waits_for(
                  shadow_q[j], shadow_q[retire_idx_s0[p]], sibling_q[retire_idx_s0[p]][j]
              )) begin
            order_bad_s0 = 1'b1;
          end
        end
        if (!shadow_q[retire_idx_s0[p]].live) once_bad_s0 = 1'b1;
        if (shadow_q[retire_idx_s0[p]].port != PORT_IDX_W'(p)) port_bad_s0 = 1'b1;
        if (trk_lb_retire_s0[p].drop != u_dut.entry_q[retire_idx_s0[p]].poisoned) begin
          poison_bad_s0 = 1'b1;
        end
        if (shadow_q[retire_idx_s0[p]].must_drop && !trk_lb_retire_s0[p].drop) begin
          poison_bad_s0 = 1'b1;
        end
        if (!shadow_q[retire_idx_s0[p]].done) data_bad_s0 = 1'b1;
      end
      if ((u_dut.pick_onehot_s0[p] & (u_dut.pick_onehot_s0[p] - 1'b1)) != '0) begin
        port_bad_s0 = 1'b1;
      end
    end
  end

  always_comb begin
    lost_bad_s0 = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (u_dut.entry_q[i].valid != shadow_q[i].live) lost_bad_s0 = 1'b1;
    end
    place_bad_s0 = (trk_lb_free_valid_q == &shadow_live_s0)
                 | (trk_lb_free_valid_q & shadow_live_s0[trk_lb_free_idx_q])
                 | (lb_trk_alloc_valid_s0 & shadow_live_s0[lb_trk_alloc_s0.trk]);
    progress_bad_s0 = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (wait_q[i] > WAIT_W'(WAIT_MAX)) progress_bad_s0 = 1'b1;
    end
  end

  // SHADOW AND CHECK FLOPS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q        <= '0;
      older_q         <= '0;
      sibling_q       <= '0;
      wait_q          <= '0;
      line_err_prev_q <= '0;
      order_bad_q     <= 1'b0;
      once_bad_q      <= 1'b0;
      lost_bad_q      <= 1'b0;
      port_bad_q      <= 1'b0;
      poison_bad_q    <= 1'b0;
      place_bad_q     <= 1'b0;
      data_bad_q      <= 1'b0;
      progress_bad_q  <= 1'b0;
      report_bad_q    <= 1'b0;
    end else begin
      shadow_q        <= shadow_d;
      older_q         <= older_d;
      sibling_q       <= sibling_d;
      wait_q          <= wait_d;
      line_err_prev_q <= lb_trk_line_err_q;
      order_bad_q     <= order_bad_s0;
      once_bad_q      <= once_bad_s0;
      lost_bad_q      <= lost_bad_s0;
      port_bad_q      <= port_bad_s0;
      poison_bad_q    <= poison_bad_s0;
      place_bad_q     <= place_bad_s0;
      data_bad_q      <= data_bad_s0;
      progress_bad_q  <= progress_bad_s0;
      report_bad_q    <= report_bad_s0;
    end
  end

  // PROPERTIES
  order_ap :
  assert property (@(posedge clk) !order_bad_q);

  once_ap :
  assert property (@(posedge clk) !once_bad_q);

  lost_ap :
  assert property (@(posedge clk) !lost_bad_q);

  port_ap :
  assert property (@(posedge clk) !port_bad_q);

  poison_ap :
  assert property (@(posedge clk) !poison_bad_q);

  place_ap :
  assert property (@(posedge clk) !place_bad_q);

  data_ap :
  assert property (@(posedge clk) !data_bad_q);

  progress_ap :
  assert property (@(posedge clk) !progress_bad_q);

  report_ap :
  assert property (@(posedge clk) !report_bad_q);

endmodule
