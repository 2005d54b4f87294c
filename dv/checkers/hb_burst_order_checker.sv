// Burst-level write order and device B rules between the ingress and the tracker.
module hb_burst_order_checker
  import hb_pkg::*;
  import hb_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] dev_awvalid,
    input logic [NUM_PORTS-1:0] dev_awready,
    input logic [NUM_PORTS-1:0][ADDR_W-1:0] dev_awaddr,
    input logic [NUM_PORTS-1:0][7:0] dev_awlen,
    input logic [NUM_PORTS-1:0][2:0] dev_awsize,
    input logic [NUM_PORTS-1:0][1:0] dev_awburst,
    input logic [NUM_PORTS-1:0] dev_wvalid,
    input logic [NUM_PORTS-1:0] dev_wready,
    input logic [NUM_PORTS-1:0] dev_bvalid,
    input logic [NUM_PORTS-1:0] dev_bready,
    input window_table_t reg_all_windows_q,
    input logic [NUM_PORTS-1:0] reg_all_port_enable_q,
    input logic lb_trk_alloc_valid_s0,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the port, entry, line, stream, kind, B entry and last flag of a placement and the entry of a
    // retire are used.
    input trk_alloc_t lb_trk_alloc_s0,
    input logic [NUM_PORTS-1:0] trk_lb_retire_valid_s0,
    input retire_t [NUM_PORTS-1:0] trk_lb_retire_s0,
    input logic [NUM_PORTS-1:0] trk_ing_retire_valid_s0,
    input piece_retire_t [NUM_PORTS-1:0] trk_ing_retire_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic lb_ace_wr_valid_s0,
    /* verilator lint_off UNUSEDSIGNAL */
    input wr_req_t lb_ace_wr_q,  // line and operation only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ace_lb_wr_ready_s0,
    input logic [NUM_PORTS-1:0] reg_ing_quiesce_q,
    input logic [NUM_PORTS-1:0] aw_dec_full_q  // a burst held in decode
);

  localparam int unsigned COUNT_W = BQ_IDX_W + 2;
  localparam int unsigned OWED_W = 12;  // signed, W beats ahead of their AW count below zero
  localparam int unsigned NC_COUNT_W = $clog2(BQ_DEPTH + 1);

  typedef struct packed {
    logic                  live;
    logic [PORT_IDX_W-1:0] port;
    logic [AXI_ID_W-1:0]   id;
    logic                  strict;
    logic                  coherent;
    logic [LINE_IDX_W-1:0] line;
    logic [BQ_IDX_W-1:0]   bq;
  } piece_shadow_t;

  // B ENTRIES
  // Entries are handed out in AW acceptance order around a ring of BQ_DEPTH, and the device
  // takes the Bs in the same order, so the oldest reserved entry is the one the next B answers.
  logic [NUM_PORTS-1:0][BQ_IDX_W-1:0] bq_head_q;  // entry of the next B
  logic [NUM_PORTS-1:0][COUNT_W-1:0] reserved_q;  // AW accepted, B not yet taken
  logic [NUM_PORTS-1:0] aw_fire_s0;
  logic [NUM_PORTS-1:0] b_fire_s0;

  // AW ACCEPTANCE
  logic [NUM_PORTS-1:0][OWED_W-1:0] owed_q;  // W beats owed to accepted AWs, signed
  logic [NUM_PORTS-1:0] aw_waited_q;  // AW offered and not taken
  logic out_of_reset_q;  // the ready flop has left reset
  logic [NUM_PORTS-1:0] owed_block_s0;

  // TRACKER ENTRIES
  piece_shadow_t [NUM_TRK-1:0] piece_q;
  logic [NUM_PORTS-1:0] head_live_s0;  // a piece of the B's burst is live
  logic [NUM_PORTS-1:0] older_live_s0;  // the retiring piece has an older burst live
  logic alloc_reserved_s0;

  // PIECES PER B ENTRY
  // Entries are indexed by the B entry index that the pieces carry, so a piece
  // counted against the wrong entry shows up as a count mismatch at either B.
  logic [NUM_PORTS-1:0][BQ_DEPTH-1:0][PIECE_COUNT_W-1:0] expected_q;  // from the AW
  logic [NUM_PORTS-1:0][BQ_DEPTH-1:0][PIECE_COUNT_W-1:0] placed_q;
  logic [NUM_PORTS-1:0][BQ_DEPTH-1:0][PIECE_COUNT_W-1:0] retired_q;
  logic [NUM_PORTS-1:0][BQ_IDX_W-1:0] bq_tail_s0;  // entry the next AW reserves
  logic [NUM_PORTS-1:0][BQ_IDX_W-1:0] retire_bq_s0;
  logic [NUM_PORTS-1:0][PIECE_COUNT_W-1:0] aw_pieces_s0;
  logic [NUM_PORTS-1:0] head_complete_s0;  // every piece of the B's burst placed and retired
  logic alloc_in_count_s0;
  logic alloc_last_ok_s0;

  // NON-COHERENT BURSTS IN FLIGHT
  // A burst is in flight from its AW handshake until one cycle after its last piece retires.
  logic [NUM_PORTS-1:0][BQ_DEPTH-1:0] nc_live_q;
  logic [NUM_PORTS-1:0][BQ_DEPTH-1:0] entry_complete_s0;
  logic [NUM_PORTS-1:0] aw_nc_s0;  // the AW on the bus decodes to a non-coherent window
  logic [NUM_PORTS-1:0][NC_COUNT_W-1:0] nc_in_flight_s0;

  // WRITENOSNOOP ISSUE
  logic wns_take_s0;
  logic wns_older_live_s0;  // a piece of an older burst of its stream is live

  // Ring distance of a B entry from the oldest reserved one of its port
  function automatic logic [COUNT_W-1:0] age(input logic [BQ_IDX_W-1:0] bq,
                                             input logic [BQ_IDX_W-1:0] head);
    logic [COUNT_W-1:0] distance;
    distance = COUNT_W'(bq) + COUNT_W'(BQ_DEPTH) - COUNT_W'(head);
    if (distance >= COUNT_W'(BQ_DEPTH)) distance = distance - COUNT_W'(BQ_DEPTH);
    return distance;
  endfunction

  assign aw_fire_s0 = dev_awvalid & dev_awready;
  assign b_fire_s0  = dev_bvalid & dev_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_head_q  <= '0;
      reserved_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        reserved_q[p] <= reserved_q[p] + COUNT_W'(aw_fire_s0[p]) - COUNT_W'(b_fire_s0[p]);
        if (b_fire_s0[p]) begin
          bq_head_q[p] <= (bq_head_q[p] == BQ_IDX_W'(BQ_DEPTH - 1)) ? '0 : bq_head_q[p] + 1'b1;
        end
      end
    end
  end

  // EXPECTED PIECES
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic        [COUNT_W-1:0] tail;
      /* verilator lint_off UNUSEDSIGNAL */
      burst_view_t               view;  // only the coherent bit is needed here
      /* verilator lint_on UNUSEDSIGNAL */
      tail = COUNT_W'(bq_head_q[p]) + reserved_q[p];
      if (tail >= COUNT_W'(BQ_DEPTH)) tail = tail - COUNT_W'(BQ_DEPTH);
      bq_tail_s0[p]   = BQ_IDX_W'(tail);
      aw_pieces_s0[p] = '0;
      aw_nc_s0[p]     = 1'b0;
      if (classify(
              reg_all_windows_q,
              reg_all_port_enable_q[p],
              dev_awaddr[p],
              dev_awlen[p],
              dev_awsize[p],
              dev_awburst[p],
              p,
              view
          ) == CLASS_GOOD) begin
        aw_pieces_s0[p] = piece_count(dev_awaddr[p], dev_awlen[p], dev_awsize[p], dev_awburst[p]);
        aw_nc_s0[p]     = !view.coherent;
      end
      retire_bq_s0[p] = piece_q[trk_lb_retire_s0[p].trk].bq;
      nc_in_flight_s0[p] = '0;
      for (int unsigned k = 0; k < BQ_DEPTH; k++) begin
        entry_complete_s0[p][k] = (placed_q[p][k] == expected_q[p][k])
            && (retired_q[p][k] == placed_q[p][k]);
        nc_in_flight_s0[p] = nc_in_flight_s0[p] + NC_COUNT_W'(nc_live_q[p][k]);
      end
      head_complete_s0[p] = entry_complete_s0[p][bq_head_q[p]];
    end
    alloc_in_count_s0 = placed_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.bq] <
        expected_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.bq];
    alloc_last_ok_s0 = lb_trk_alloc_s0.piece.last ==
        (placed_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.bq] + 1'b1 ==
         expected_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.bq]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
      placed_q   <= '0;
      retired_q  <= '0;
    end else begin
      if (lb_trk_alloc_valid_s0) begin
        placed_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.bq] <=
            placed_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.bq] + 1'b1;
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (trk_lb_retire_valid_s0[p]) begin
          retired_q[p][retire_bq_s0[p]] <= retired_q[p][retire_bq_s0[p]] + 1'b1;
        end
        if (aw_fire_s0[p]) begin
          expected_q[p][bq_tail_s0[p]] <= aw_pieces_s0[p];
          placed_q[p][bq_tail_s0[p]]   <= '0;
          retired_q[p][bq_tail_s0[p]]  <= '0;
        end
      end
    end
  end

  // The flag clears at the end of the first cycle that shows the burst complete.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nc_live_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        nc_live_q[p] <= nc_live_q[p] & ~entry_complete_s0[p];
        if (aw_fire_s0[p]) nc_live_q[p][bq_tail_s0[p]] <= aw_nc_s0[p];
      end
    end
  end

  // OWED W BEATS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q         <= '0;
      aw_waited_q    <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        owed_q[p] <= owed_q[p] + (aw_fire_s0[p] ? OWED_W'(dev_awlen[p]) + OWED_W'(1) : '0)
                   - OWED_W'(dev_wvalid[p] && dev_wready[p]);
      end
      aw_waited_q <= dev_awvalid & ~dev_awready;
    end
  end

  // An AW is taken while no W beat is owed, or while the beats owed and its own stay within
  // the owed-beat limit. Its length is known only once it has been offered for a cycle.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      owed_block_s0[p] = ($signed(owed_q[p]) > 0) &&
          !(aw_waited_q[p] && ($signed(owed_q[p] + OWED_W'(dev_awlen[p]) + OWED_W'(1)) <=
                               $signed(OWED_W'(OWED_BEATS_MAX))));
    end
  end

  // PIECE SHADOW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (trk_lb_retire_valid_s0[p]) piece_q[trk_lb_retire_s0[p].trk].live <= 1'b0;
      end
      if (lb_trk_alloc_valid_s0) begin
        piece_q[lb_trk_alloc_s0.trk] <= '{
            live: 1'b1,
            port: lb_trk_alloc_s0.port,
            id: lb_trk_alloc_s0.piece.id,
            strict: lb_trk_alloc_s0.piece.strict,
            coherent: lb_trk_alloc_s0.piece.coherent,
            line: lb_trk_alloc_s0.line,
            bq: lb_trk_alloc_s0.piece.bq
        };
      end
    end
  end

  // SCANS
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [AXI_ID_W-1:0] retiring_id;
      logic                retiring_strict;
      logic [BQ_IDX_W-1:0] retiring_bq;
      retiring_id      = piece_q[trk_lb_retire_s0[p].trk].id;
      retiring_strict  = piece_q[trk_lb_retire_s0[p].trk].strict;
      retiring_bq      = piece_q[trk_lb_retire_s0[p].trk].bq;
      head_live_s0[p]  = 1'b0;
      older_live_s0[p] = 1'b0;
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if (piece_q[i].live && (piece_q[i].port == PORT_IDX_W'(p))) begin
          if (piece_q[i].bq == bq_head_q[p]) head_live_s0[p] = 1'b1;
          if ((piece_q[i].strict || retiring_strict || (piece_q[i].id == retiring_id)) && (age(
                  piece_q[i].bq, bq_head_q[p]
              ) < age(
                  retiring_bq, bq_head_q[p]
              ))) begin
            older_live_s0[p] = 1'b1;
          end
        end
      end
    end
    alloc_reserved_s0 = age(lb_trk_alloc_s0.piece.bq, bq_head_q[lb_trk_alloc_s0.port]) <
        reserved_q[lb_trk_alloc_s0.port];
  end

  // A non-coherent line holds exactly one piece, the one its WriteNoSnoop writes.
  assign wns_take_s0 = lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0
      && (lb_ace_wr_q.op == WR_WRITE_NO_SNOOP);

  always_comb begin
    wns_older_live_s0 = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (piece_q[i].live && !piece_q[i].coherent && (piece_q[i].line == lb_ace_wr_q.line)) begin
        for (int unsigned j = 0; j < NUM_TRK; j++) begin
          if (piece_q[j].live && (piece_q[j].port == piece_q[i].port)
              && (piece_q[j].strict || piece_q[i].strict || (piece_q[j].id == piece_q[i].id))
              && (age(
                  piece_q[j].bq, bq_head_q[piece_q[j].port]
              ) < age(
                  piece_q[i].bq, bq_head_q[piece_q[i].port]
              ))) begin
            wns_older_live_s0 = 1'b1;
          end
        end
      end
    end
  end

  // B ENTRY COUNT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    reserved_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) reserved_q[p] <= COUNT_W'(BQ_DEPTH));

    // A device B answers a burst none of whose pieces is still live.
    b_after_pieces_a :
    assert property (@(posedge clk) disable iff (!rst_n) dev_bvalid[p] |-> !head_live_s0[p]);

    awready_full_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (reserved_q[p] == COUNT_W'(BQ_DEPTH)) |-> !dev_awready[p]);

    // AWREADY is low only in reset and the cycle after it, under quiesce, with a burst in decode, at the admission
    // limit, with every B entry reserved or with too many W beats owed.
    awready_reason_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !dev_awready[p] |-> (!out_of_reset_q || reg_ing_quiesce_q[p] || aw_dec_full_q[p]
                             || (nc_in_flight_s0[p] >= NC_COUNT_W'(NC_BURSTS_MAX))
                             || (reserved_q[p] == COUNT_W'(BQ_DEPTH)) || owed_block_s0[p]));

    // A port with NC_BURSTS_MAX non-coherent bursts in flight takes no AW of either kind.
    nc_admission_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_fire_s0[p] |-> (nc_in_flight_s0[p] < NC_COUNT_W'(NC_BURSTS_MAX)));

    // A device B answers a burst whose pieces, as many as its AW makes, have all been placed
    // and retired. An error burst has none.
    b_after_all_pieces_a :
    assert property (@(posedge clk) disable iff (!rst_n) dev_bvalid[p] |-> head_complete_s0[p]);

    retire_port_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |->
        (piece_q[trk_lb_retire_s0[p].trk].live
         && (piece_q[trk_lb_retire_s0[p].trk].port == PORT_IDX_W'(p))));

    b_reserved_a :
    assert property (@(posedge clk) disable iff (!rst_n) dev_bvalid[p] |-> (reserved_q[p] != '0));

    // A piece retires only once every piece of the older bursts of its stream has retired.
    retire_after_older_bursts_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |-> !older_live_s0[p]);

    retire_report_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ing_retire_valid_s0[p] == trk_lb_retire_valid_s0[p]);

    retire_report_entry_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |->
        (trk_ing_retire_s0[p].bq == piece_q[trk_lb_retire_s0[p].trk].bq));
  end

  // A piece carries a B entry that its port holds reserved.
  alloc_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n) lb_trk_alloc_valid_s0 |-> alloc_reserved_s0);

  // A burst gets no more pieces than its AW makes, and the last of them is marked last.
  alloc_piece_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) lb_trk_alloc_valid_s0 |-> alloc_in_count_s0);

  alloc_last_piece_a :
  assert property (@(posedge clk) disable iff (!rst_n) lb_trk_alloc_valid_s0 |-> alloc_last_ok_s0);

  // A WriteNoSnoop leaves only once every piece of the older bursts of its stream has retired.
  wns_after_older_bursts_a :
  assert property (@(posedge clk) disable iff (!rst_n) wns_take_s0 |-> !wns_older_live_s0);

endmodule

bind hb_iocb hb_burst_order_checker u_hb_burst_order_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .dev_awvalid(dev_awvalid),
    .dev_awready(dev_awready),
    .dev_awaddr(dev_awaddr),
    .dev_awlen(dev_awlen),
    .dev_awsize(dev_awsize),
    .dev_awburst(dev_awburst),
    .dev_wvalid(dev_wvalid),
    .dev_wready(dev_wready),
    .dev_bvalid(dev_bvalid),
    .dev_bready(dev_bready),
    .reg_all_windows_q(reg_all_windows_q),
    .reg_all_port_enable_q(reg_all_port_enable_q),
    .lb_trk_alloc_valid_s0(lb_trk_alloc_valid_s0),
    .lb_trk_alloc_s0(lb_trk_alloc_s0),
    .trk_lb_retire_valid_s0(trk_lb_retire_valid_s0),
    .trk_lb_retire_s0(trk_lb_retire_s0),
    .trk_ing_retire_valid_s0(trk_ing_retire_valid_s0),
    .trk_ing_retire_s0(trk_ing_retire_s0),
    .lb_ace_wr_valid_s0(lb_ace_wr_valid_s0),
    .lb_ace_wr_q(lb_ace_wr_q),
    .ace_lb_wr_ready_s0(ace_lb_wr_ready_s0),
    .reg_ing_quiesce_q(reg_ing_quiesce_q),
    .aw_dec_full_q({
      u_ingress.g_port[1].u_port.u_aw.aw_port_dec_full_q,
      u_ingress.g_port[0].u_port.u_aw.aw_port_dec_full_q
    })
);
