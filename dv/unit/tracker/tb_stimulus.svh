// Random bursts of pieces, data, line events and drop clears in the order the line buffer and
// ingress would produce them.
class tb_stimulus;
  tb_rng rng;

  // knobs in percent per cycle
  int unsigned alloc_rate = 60;
  int unsigned data_rate = 70;
  int unsigned own_rate = 8;
  int unsigned lose_rate = 3;
  int unsigned line_err_rate = 1;  // per unowned line, in tenths of a percent
  int unsigned clear_rate = 1;
  int unsigned strict_rate = 40;
  int unsigned nc_line_rate = 30;
  int unsigned burst_pieces_max = 4;
  int unsigned burst_err_rate = 5;
  int unsigned b_drain_rate = 90;  // device takes the oldest finished B
  int unsigned lines_used = 8;
  int unsigned ids_used = 4;
  bit draining = 0;

  // placement bookkeeping from the line buffer side
  bit span_live[NUM_TRK];
  bit [LINE_IDX_W-1:0] span_line[NUM_TRK];
  bit [LINE_OFS_W-1:0] span_lo[NUM_TRK];
  bit [LINE_OFS_W-1:0] span_hi[NUM_TRK];
  bit [PORT_IDX_W-1:0] span_port[NUM_TRK];
  bit [BQ_IDX_W-1:0] span_bq[NUM_TRK];
  bit owned[NUM_LINES];
  bit line_coherent[NUM_LINES];  // fixed per line, as a line buffer line is one or the other

  // burst being cut into pieces, per port
  bit open[NUM_PORTS];
  int unsigned open_left[NUM_PORTS];
  int unsigned open_serial[NUM_PORTS];
  bit [AXI_ID_W-1:0] open_id[NUM_PORTS];
  bit open_strict[NUM_PORTS];
  bit open_coherent[NUM_PORTS];
  bit [BQ_IDX_W-1:0] open_bq[NUM_PORTS];
  int unsigned next_serial;

  // B entries per port, reserved in AW order and freed in the same order
  bit bq_reserved[NUM_PORTS][BQ_DEPTH];
  bit bq_closed[NUM_PORTS][BQ_DEPTH];  // last piece placed
  int unsigned bq_live[NUM_PORTS][BQ_DEPTH];  // pieces placed and not retired
  int unsigned bq_head[NUM_PORTS];
  int unsigned bq_tail[NUM_PORTS];
  int unsigned bursts_done;
  int unsigned bq_full_cycles;  // a new burst found every B entry of its port reserved

  // per-port data owed, in placement order
  int unsigned data_trk[NUM_PORTS][$];
  int unsigned data_words[NUM_PORTS][$];
  bit data_err[NUM_PORTS][$];

  function new(int unsigned seed);
    rng = new(seed);
    foreach (line_coherent[l]) line_coherent[l] = !rng.chance(nc_line_rate);
    line_coherent[0] = 1;
    line_coherent[1] = 0;
    next_serial = 0;
    bursts_done = 0;
    bq_full_cycles = 0;
  endfunction

  function bit span_free(bit [LINE_IDX_W-1:0] line, int unsigned lo, int unsigned hi);
    foreach (span_live[i]) begin
      if (span_live[i] && span_line[i] == line && !(hi < int'(span_lo[i]) || int'(span_hi[i]) < lo))
        return 0;
    end
    return 1;
  endfunction

  function bit data_owed();
    for (int p = 0; p < NUM_PORTS; p++) if (data_trk[p].size() != 0) return 1;
    return 0;
  endfunction

  function bit burst_open();
    for (int p = 0; p < NUM_PORTS; p++) if (open[p]) return 1;
    return 0;
  endfunction

  function bit b_pending();
    for (int p = 0; p < NUM_PORTS; p++) if (bq_head[p] != bq_tail[p]) return 1;
    return 0;
  endfunction

  // Opens a burst on a port if its next B entry is free
  function bit open_burst(int unsigned p);
    int unsigned b = bq_tail[p] % BQ_DEPTH;
    if (bq_reserved[p][b]) begin
      bq_full_cycles++;
      return 0;
    end
    bq_reserved[p][b] = 1;
    bq_closed[p][b]   = 0;
    bq_live[p][b]     = 0;
    bq_tail[p]++;
    open[p]          = 1;
    open_left[p]     = rng.range(1, burst_pieces_max);
    open_serial[p]   = next_serial++;
    open_id[p]       = AXI_ID_W'(rng.range(0, ids_used - 1));
    open_strict[p]   = rng.chance(strict_rate);
    open_coherent[p] = !rng.chance(nc_line_rate);
    open_bq[p]       = BQ_IDX_W'(b);
    return 1;
  endfunction

  // B entries leave in AW order once every piece of their burst has retired
  function void drain_b();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned b = bq_head[p] % BQ_DEPTH;
      bit ready = draining || rng.chance(b_drain_rate);
      if (ready && bq_head[p] != bq_tail[p] && bq_closed[p][b] && bq_live[p][b] == 0) begin
        bq_reserved[p][b] = 0;
        bq_head[p]++;
        bursts_done++;
      end
    end
  endfunction

  // NEXT CYCLE
  function trk_stim_t next(bit free_valid, bit [TRK_IDX_W-1:0] free_idx);
    trk_stim_t s = '0;

    // line ownership, snoop loss and ownership errors
    for (int l = 0; l < NUM_LINES; l++) begin
      if (!owned[l]) begin
        if (rng.chance(draining ? 30 : own_rate)) begin
          owned[l]       = 1;
          s.owned_set[l] = 1;
        end else if (!draining && rng.range(0, 999) < line_err_rate) begin
          s.line_err[l] = 1;
        end
      end else if (!draining && rng.chance(lose_rate)) begin
        owned[l] = 0;
      end
      s.commit_ok[l] = owned[l];
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      s.drop_clear[p] = !draining && rng.range(0, 999) < clear_rate * 10;
    end
    drain_b();

    // data words for the oldest piece of each port still owed data
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (data_trk[p].size() != 0 && (draining || rng.chance(data_rate))) begin
        s.word_fire[p] = 1;
        s.word[p].trk  = TRK_IDX_W'(data_trk[p][0]);
        s.word[p].line = span_line[data_trk[p][0]];
        s.word[p].strb = 16'(rng.next());
        s.word[p].data = {rng.next(), rng.next(), rng.next(), rng.next()};
        data_words[p][0]--;
        if (data_words[p][0] == 0) begin
          s.word[p].piece_end = 1;
          s.word[p].burst_err = data_err[p][0];
          void'(data_trk[p].pop_front());
          void'(data_words[p].pop_front());
          void'(data_err[p].pop_front());
        end
      end
    end

    // one placement per cycle, the next piece of a port's open burst or a new burst
    if (free_valid && rng.chance(draining ? 100 : alloc_rate)) begin
      int unsigned p = rng.range(0, NUM_PORTS - 1);
      int unsigned line = rng.range(0, lines_used - 1);
      int unsigned lo = rng.range(0, LINE_BYTES - 1);
      int unsigned hi = rng.chance(20) ? LINE_BYTES - 1 : lo + rng.range(0, 15);
      bit go;
      if (hi > LINE_BYTES - 1) hi = LINE_BYTES - 1;
      if (rng.chance(10)) begin
        lo = 0;
        hi = LINE_BYTES - 1;
      end
      if (draining && !open[p] && open[1-p]) p = 1 - p;
      go = open[p] || (!draining && open_burst(p));
      if (go && line_coherent[line] != open_coherent[p]) go = 0;
      if (go && span_free(LINE_IDX_W'(line), lo, hi)) begin
        int unsigned b = int'(open_bq[p]);
        open_left[p]--;
        s.alloc_valid           = 1;
        s.alloc_burst           = open_serial[p];
        s.alloc.port            = PORT_IDX_W'(p);
        s.alloc.trk             = free_idx;
        s.alloc.line            = LINE_IDX_W'(line);
        s.alloc.piece.id        = open_id[p];
        s.alloc.piece.strict    = open_strict[p];
        s.alloc.piece.coherent  = open_coherent[p];
        s.alloc.piece.line_addr = LINE_ADDR_W'(rng.next());
        s.alloc.piece.byte_lo   = LINE_OFS_W'(lo);
        s.alloc.piece.byte_hi   = LINE_OFS_W'(hi);
        s.alloc.piece.last      = (open_left[p] == 0);
        s.alloc.piece.bq        = open_bq[p];
        span_live[free_idx]     = 1;
        span_line[free_idx]     = LINE_IDX_W'(line);
        span_lo[free_idx]       = LINE_OFS_W'(lo);
        span_hi[free_idx]       = LINE_OFS_W'(hi);
        span_port[free_idx]     = PORT_IDX_W'(p);
        span_bq[free_idx]       = open_bq[p];
        bq_live[p][b]++;
        data_trk[p].push_back(int'(free_idx));
        data_words[p].push_back(rng.range(1, WORDS_PER_LINE));
        data_err[p].push_back(s.alloc.piece.last && rng.chance(burst_err_rate));
        if (s.alloc.piece.last) begin
          open[p]         = 0;
          bq_closed[p][b] = 1;
        end
      end
    end
    return s;
  endfunction

  // retires release their spans and B entry counts
  function void observe(trk_obs_t obs);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (obs.retire_valid[p]) begin
        int unsigned t = int'(obs.retire[p].trk);
        if (span_live[t]) bq_live[span_port[t]][span_bq[t]]--;
        span_live[t] = 0;
      end
    end
  endfunction
endclass
